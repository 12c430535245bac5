// Rotated surface code geometry for stimulus and counter checks
#pragma once
#include <cstdint>
#include <vector>

namespace mq {

struct Lattice {
  int d;
  std::vector<int> ancilla;  // (i, j) -> n, or -1

  explicit Lattice(int distance) : d(distance), ancilla((distance + 1) * (distance + 1), -1) {
    int n = 0;
    for (int i = 0; i <= d; i++)
      for (int j = 0; j <= d; j++)
        if (exists(i, j)) ancilla[i * (d + 1) + j] = n++;
  }

  bool exists(int i, int j) const {
    if (i < 0 || j < 0 || i > d || j > d) return false;
    bool inner = i >= 1 && i <= d - 1 && j >= 1 && j <= d - 1;
    bool top_bottom = (i == 0 || i == d) && j >= 1 && j <= d - 1 && (i + j) % 2 == 0;
    bool left_right = (j == 0 || j == d) && i >= 1 && i <= d - 1 && (i + j) % 2 == 1;
    return inner || top_bottom || left_right;
  }

  int plaquette_type(int i, int j) const { return (i + j) % 2; }
  int index(int i, int j) const { return exists(i, j) ? ancilla[i * (d + 1) + j] : -1; }
  int ancillas() const { return d * d - 1; }
  int slots() const { return (d - 1) / 2; }

  // local frame of a type to global coordinates
  void plaquette_global(int type, int u, int v, int &i, int &j) const {
    if (type == 0) {
      i = u;
      j = v;
    } else {
      i = d - v;
      j = u;
    }
  }
  int qubit_global(int type, int a, int b) const { return type == 0 ? a * d + b : (d - 1 - b) * d + a; }
  int slot_v(int u, int s) const { return u % 2 == 0 ? 2 * s + 2 : 2 * s + 1; }

  int detector_ancilla(int type, int u, int s) const {
    int i, j;
    plaquette_global(type, u, slot_v(u, s), i, j);
    return index(i, j);
  }

  int readout_parity(int i, int j, const std::vector<uint8_t> &readout) const {
    int parity = 0;
    for (int r = i - 1; r <= i; r++)
      for (int c = j - 1; c <= j; c++)
        if (r >= 0 && c >= 0 && r < d && c < d) parity ^= readout[r * d + c] & 1;
    return parity;
  }
};

}  // namespace mq
