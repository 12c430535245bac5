// Breadth-first searches of the peel, with the size, depth and frontier of each cluster
#ifndef MQ_SEARCH_H
#define MQ_SEARCH_H

#include <algorithm>
#include <cstddef>
#include <deque>
#include <set>
#include <utility>
#include <vector>

#include "../mq_graph.h"

namespace mq {

struct ClusterSearch {
  int root = -1;           // window address of the search root
  int root_layer = 0;
  int root_row = 0;
  int root_slot = 0;
  bool root_space_boundary = false;  // the root has a space-boundary edge, grown or not
  int size = 0;            // detectors reached, the root included
  int defects = 0;
  int depth = 0;           // largest search level, 0 for a lone root
  int frontier = 0;        // most detectors claimed but not yet expanded
  int frontier_entry = 0;  // entries expanded when the frontier was largest
};

// Grown edges between two detectors, as address pairs (lower first)
inline std::set<std::pair<int, int>> search_grown_pairs(const Window &window, const WindowResult &result) {
  Geometry geometry = window_geometry(window);
  std::set<std::pair<int, int>> pairs;
  for (const Edge &edge : result.grown) {
    int fl, fu, fs;
    bool boundary;
    if (!neighbour(window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, boundary) || boundary) continue;
    int near = geometry.address(edge.layer, edge.row, edge.slot), far = geometry.address(fl, fu, fs);
    pairs.insert({std::min(near, far), std::max(near, far)});
  }
  return pairs;
}

// The searches of the peel in the order of the decoder specification. Roots are the defects in
// window address order that no earlier search reached, and a search expands its detectors first in,
// first out, claiming the far ends of grown edges in direction order 0 to 9. The frontier is counted
// after each expansion, so a detector being expanded no longer counts.
inline std::vector<ClusterSearch> cluster_searches(const Window &window, const WindowResult &result) {
  Geometry geometry = window_geometry(window);
  std::set<std::pair<int, int>> grown = search_grown_pairs(window, result);
  std::vector<uint8_t> claimed(window.events.size(), 0);
  std::vector<int> level(window.events.size(), 0);
  std::vector<ClusterSearch> searches;

  for (size_t root = 0; root < window.events.size(); root++) {
    if (!window.events[root] || claimed[root]) continue;
    ClusterSearch search;
    search.root = int(root);
    search.root_layer = int(root) / geometry.per_layer;
    search.root_row = (int(root) / geometry.slots) % geometry.rows;
    search.root_slot = int(root) % geometry.slots;
    for (int dir = 0; dir < 4; dir++) {
      int fl, fu, fs;
      bool boundary;
      if (neighbour(window, search.root_layer, search.root_row, search.root_slot, dir, fl, fu, fs, boundary) &&
          boundary)
        search.root_space_boundary = true;
    }

    std::deque<int> queue{int(root)};
    claimed[root] = 1;
    level[root] = 0;
    while (!queue.empty()) {
      int at = queue.front();
      queue.pop_front();
      search.size++;
      search.defects += window.events[size_t(at)];
      search.depth = std::max(search.depth, level[size_t(at)]);
      int l = at / geometry.per_layer, u = (at / geometry.slots) % geometry.rows, s = at % geometry.slots;
      for (int dir = 0; dir < kDirections; dir++) {
        int fl, fu, fs;
        bool boundary;
        if (!neighbour(window, l, u, s, dir, fl, fu, fs, boundary) || boundary) continue;
        int far = geometry.address(fl, fu, fs);
        if (claimed[size_t(far)] || !grown.count({std::min(at, far), std::max(at, far)})) continue;
        claimed[size_t(far)] = 1;
        level[size_t(far)] = level[size_t(at)] + 1;
        queue.push_back(far);
      }
      if (int(queue.size()) > search.frontier) {
        search.frontier = int(queue.size());
        search.frontier_entry = search.size;
      }
    }
    searches.push_back(search);
  }
  return searches;
}

// The search with the largest frontier, or an empty one when the window has no defect
inline ClusterSearch widest_search(const std::vector<ClusterSearch> &searches) {
  ClusterSearch widest;
  for (const ClusterSearch &search : searches)
    if (search.frontier > widest.frontier || widest.root < 0) widest = search;
  return widest;
}

}  // namespace mq

#endif
