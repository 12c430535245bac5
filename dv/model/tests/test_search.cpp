// Cluster size, depth and frontier of the peel searches on small hand-built trees
#include "mq_check.h"
#include "mq_search.h"

using namespace mq;

namespace {

Window one_layer(int d) {
  const Geometry geometry(d);
  Window window;
  window.d = d;
  window.type = 0;
  window.layers = 1;
  window.top_open = false;
  window.events.assign(size_t(geometry.per_layer), 0);
  window.erasures.assign(window.events.size(), 0);
  return window;
}

void expect(Check &check, const std::string &what, const ClusterSearch &search, int size, int depth, int frontier) {
  if (search.size != size || search.depth != depth || search.frontier != frontier)
    check.fail(format(what, ": size ", search.size, ", depth ", search.depth, ", frontier ", search.frontier,
                      " instead of ", size, ", ", depth, ", ", frontier));
}

}  // namespace

int main() {
  Check check("model_search");

  // At d = 7 the detector c = (3, 3) has four space neighbours: NW a, NE b, SW e and SE f
  const int d = 7;
  const Geometry geometry(d);
  const int c = geometry.address(0, 3, geometry.slot(3, 3));
  const int a = geometry.address(0, 2, geometry.slot(2, 2));
  const int b = geometry.address(0, 2, geometry.slot(2, 4));
  const int e = geometry.address(0, 4, geometry.slot(4, 2));
  const int f = geometry.address(0, 4, geometry.slot(4, 4));
  WindowResult star;
  for (int dir = kDirNW; dir <= kDirSE; dir++) star.grown.push_back({0, 3, geometry.slot(3, 3), dir, false});

  // Rooted at the centre, all four leaves wait at once
  Window window = one_layer(d);
  window.events[size_t(c)] = 1;
  window.events[size_t(f)] = 1;
  std::vector<ClusterSearch> searches = cluster_searches(window, star);
  if (searches.size() != 1) check.fail(format(searches.size(), " searches of the star instead of 1"));
  expect(check, "star from its centre", searches[0], 5, 1, 4);
  if (searches[0].defects != 2) check.fail("star from its centre: defect count");

  // Rooted at leaf a, the centre is expanded alone and then claims the other three
  window = one_layer(d);
  window.events[size_t(a)] = 1;
  window.events[size_t(e)] = 1;
  searches = cluster_searches(window, star);
  expect(check, "star from a leaf", searches[0], 5, 2, 3);
  if (searches[0].root != a) check.fail("star from a leaf: the root is not the lowest defect");

  // The path a, c, f rooted at a, and a lone defect b as a second search
  WindowResult path;
  path.grown = {{0, 2, geometry.slot(2, 2), kDirSE, false}, {0, 3, geometry.slot(3, 3), kDirSE, false}};
  window = one_layer(d);
  window.events[size_t(a)] = 1;
  window.events[size_t(b)] = 1;
  window.events[size_t(f)] = 1;
  searches = cluster_searches(window, path);
  if (searches.size() != 2) check.fail(format(searches.size(), " searches of the path instead of 2"));
  expect(check, "path", searches[0], 3, 2, 1);
  if (searches.size() == 2) expect(check, "lone defect", searches[1], 1, 0, 0);
  if (widest_search(searches).root != a) check.fail("the widest search is not the path");

  // A space-boundary root at d = 7: (1, 1) has its NW and SW edges on the boundary
  window = one_layer(d);
  const int edge = geometry.address(0, 1, geometry.slot(1, 1));
  window.events[size_t(edge)] = 1;
  searches = cluster_searches(window, WindowResult());
  if (!searches[0].root_space_boundary || searches[0].root_row != 1 || searches[0].root_slot != 0)
    check.fail("boundary root not recognised");
  if (cluster_searches(window, star).size() != 1 || cluster_searches(one_layer(d), star).size() != 0)
    check.fail("search count of windows without a tree");

  return check.finish();
}
