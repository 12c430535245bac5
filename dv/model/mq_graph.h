// Window-level decoder of one graph type: growth by unit steps and peeling
#ifndef MQ_GRAPH_H
#define MQ_GRAPH_H

#include <cstdint>
#include <vector>

namespace mq {

// Indexed [type 0 X, 1 Z][class 0 FIRST, 1 BULK, 2 FINAL][kind 0 SPACE, 1 TIME, 2 DIAG][a or u][b or s].
// Every entry is 2 after construction, as after rst_n, which grows edges by halves.
struct WeightTable {
  uint8_t w[2][3][3][32][32];
  WeightTable();
};

// Same indexing with real weights, for the accuracy comparison
struct FloatWeightTable {
  double w[2][3][3][32][32];
  FloatWeightTable();
};

enum LayerClass { kClassFirst = 0, kClassBulk = 1, kClassFinal = 2 };
enum EdgeKind { kKindSpace = 0, kKindTime = 1, kKindDiag = 2 };
enum Direction {
  kDirNW = 0, kDirNE = 1, kDirSW = 2, kDirSE = 3, kDirDN = 4,
  kDirUP = 5, kDirDNW = 6, kDirDNE = 7, kDirUSW = 8, kDirUSE = 9
};
constexpr int kDirections = 10;
constexpr int kRadiusMax = 15;

// Layer modes of the two-patch lattice
enum LayerMode { kModeSplit = 0, kModeFirstMerged = 1, kModeMerged = 2, kModeFirstSplit = 3 };

// Kinds of boundary edge
enum BoundaryKind { kNotBoundary = 0, kBoundarySpace, kBoundaryTime, kBoundaryBottom, kBoundaryMerge, kBoundarySeamEnd };

// Lattice of one distance in a type's local frame. One patch: d + 1 rows of (d - 1) / 2 slots.
// Two patches: the M frame has d + 1 rows of d slots (slot (d - 1) / 2 is the seam), the O frame
// 2d + 2 rows of (d - 1) / 2 slots.
struct Geometry {
  int d;
  int rows;
  int slots;
  int per_layer;
  int patches = 1;
  int frame = 0;      // 0 identity (X of one patch, M of two), 1 turned (Z of one patch, O of two)
  int a_limit;        // data qubits (a, b) have a < a_limit and b < b_limit
  int b_limit;

  explicit Geometry(int distance);
  Geometry(int distance, int patch_count, int frame_kind);
  int column_limit() const { return 2 * slots; }  // largest v of a plaquette
  int seam_slot() const { return (patches == 2 && frame == 0) ? (d - 1) / 2 : -1; }
  bool strip_qubit(int a, int b) const { return patches == 2 && (frame == 0 ? b == d : a == d); }
  int column(int u, int s) const;                                // v of (u, s)
  int slot(int u, int v) const;                                  // s of (u, v)
  int address(int l, int u, int s) const { return (l * rows + u) * slots + s; }

  // Space or diagonal direction: its data qubit (a, b). False for 4 and 5 or a missing qubit.
  bool data_qubit(int u, int s, int dir, int &a, int &b) const;
  // Global raster index q of local data qubit (a, b) of a type. With two patches the frame decides and
  // q follows the two-patch order: A, then B, then the strip.
  int raster(int type, int a, int b) const;
  // Global (r, c) of local data qubit (a, b) in this geometry's frame
  void global(int a, int b, int &r, int &c) const;
  // Local (type, u, s) of ancilla n in the controller order
  void ancilla(int n, int &type, int &u, int &s) const;
  int ancillas() const { return d * d - 1; }
};

// One window of one type. Events and erasures are indexed by Geometry::address (dense for the live d).
struct Window {
  int d = 3;
  int type = 0;
  int layers = 1;         // window height, 1 to 2d
  bool top_open = true;   // time-boundary edges at the top layer
  bool bottom_open = false;  // layer-1 DN, DNW and DNE go to the boundary, not to layer 0
  bool first = false;     // window layer 0 is experiment layer 0 (class FIRST)
  bool final = false;     // the top layer is the basis type's final layer (class FINAL)
  bool two_patches = false;
  bool measured = false;  // two patches: this type is the measured type M of the merge
  std::vector<uint8_t> modes;  // LayerMode per window layer, empty for all split
  std::vector<uint8_t> events;
  std::vector<uint8_t> erasures;
};

// An edge named from one end detector (window layer, row, slot) and a direction code.
// Boundary edges have no far end. Canonical names start at the lower window address
// (codes 2, 3, 5, 8 and 9), except boundary edges, which keep their own code.
struct Edge {
  int layer;
  int row;
  int slot;
  int dir;
  bool boundary;
  bool operator<(const Edge &other) const;
  bool operator==(const Edge &other) const;
};

struct WindowResult {
  std::vector<uint8_t> radius;    // per detector address, 0 to 15
  std::vector<Edge> grown;        // canonical, sorted
  std::vector<Edge> correction;   // canonical, sorted
  int steps = 0;                  // unit steps taken
};

struct FloatWindowResult {
  std::vector<double> radius;
  std::vector<Edge> grown;
  std::vector<Edge> correction;
  int events = 0;                 // growth advances taken
};

WindowResult decode_window(const Window &window, const WeightTable &weights);
// The same growth with the hardware's pass rule, which must give the same result in fewer passes
// (steps then counts passes)
WindowResult decode_window_by_passes(const Window &window, const WeightTable &weights);
FloatWindowResult decode_window_float(const Window &window, const FloatWeightTable &weights);

// Weight of one edge as the engine sees it (erasure applied), and the layer class helper
int edge_weight(const Window &window, const WeightTable &weights, int l, int u, int s, int dir);
int layer_class(const Window &window, int l);

Geometry window_geometry(const Window &window);

// Two-patch index of data qubit (r, c): A r * d + c, B d * d + r * d + c - d - 1, strip 2 d * d + r
int surgery_qubit(int d, int r, int c);

// Plaquette of the two-patch lattice in ancilla order n
struct SurgeryPlaquette {
  int i, j;
  int type;         // 0 X, 1 Z
  bool measured;    // role M
  int patch;        // 0 A, 1 B, 2 seam M
  bool seam_o;      // A's right or B's left O edge, weight four while merged
  int corner[4];    // two-patch data index of NW, NE, SW, SE while merged, or -1
  int split_corner[4];
  int u, s;         // detector in the type's local frame
};
std::vector<SurgeryPlaquette> surgery_lattice(int d, int merge_xx);

// Far end of direction dir from (l, u, s): true and the far detector, or false for no edge.
// A boundary edge returns true with boundary set. A bottom-boundary edge of an open-bottom window
// also returns the layer-0 detector it replaces, whose erasure flag still counts for its weight.
bool neighbour(const Window &window, int l, int u, int s, int dir, int &fl, int &fu, int &fs, bool &boundary);
// The same, with the kind of boundary. A merge-boundary edge returns the eventless detector it replaces.
bool neighbour_kind(const Window &window, int l, int u, int s, int dir, int &fl, int &fu, int &fs,
                    BoundaryKind &kind);

// Canonical name of an edge named from either end
Edge canonical(const Window &window, const Edge &edge);

// Detection events on the ends of a set of edges (each boundary edge counts once), by address.
// The boundary of every correction must equal the window's defect set.
std::vector<uint8_t> edge_boundary(const Window &window, const std::vector<Edge> &edges);

}  // namespace mq

#endif
