#include "mq_model.h"

#include <set>
#include <tuple>
#include <utility>

namespace mq {

int stab_payload_beats(int d) { return (d * d - 1 + 31) / 32; }

int frame_payload_beats(int d) { return (d * d + 63) / 64; }

int surgery_stab_beats(int d) { return (2 * d * d + d - 1 + 31) / 32; }

int surgery_readout_beats(int d) { return (2 * d * d + 63) / 64; }

int surgery_frame_beats(int d) { return (2 * d * d + d + 63) / 64; }

// Record headers

RecordHeader decode_header(uint64_t beat) {
  RecordHeader header;
  header.kind = static_cast<int>(beat & 0xF);
  header.type = static_cast<int>((beat >> 4) & 1);
  header.round = static_cast<int>((beat >> 8) & 0xFFFF);
  header.code = static_cast<int>((beat >> 24) & 0xFF);
  header.seq = static_cast<int>((beat >> 32) & 0xFFFF);
  header.outcome = static_cast<int>((beat >> 48) & 1);
  header.raw = static_cast<int>((beat >> 49) & 1);
  header.corr = static_cast<int>((beat >> 50) & 1);
  header.patch = static_cast<int>((beat >> 5) & 1);
  return header;
}

uint64_t encode_header(const RecordHeader &header) {
  return (static_cast<uint64_t>(header.kind) & 0xF) | ((static_cast<uint64_t>(header.type) & 1) << 4) |
         ((static_cast<uint64_t>(header.patch) & 1) << 5) |
         ((static_cast<uint64_t>(header.round) & 0xFFFF) << 8) | ((static_cast<uint64_t>(header.code) & 0xFF) << 24) |
         ((static_cast<uint64_t>(header.seq) & 0xFFFF) << 32) | ((static_cast<uint64_t>(header.outcome) & 1) << 48) |
         ((static_cast<uint64_t>(header.raw) & 1) << 49) | ((static_cast<uint64_t>(header.corr) & 1) << 50);
}

// Packets

static uint64_t packet_header(int kind, int round) {
  return (static_cast<uint64_t>(kind) & 0xF) | ((static_cast<uint64_t>(round) & 0xFFFF) << 8);
}

Packet make_stab_packet(int d, int kind, int round, const std::vector<uint8_t> &outcome,
                        const std::vector<uint8_t> &erasure) {
  const int beats = stab_payload_beats(d);
  std::vector<uint64_t> payload(beats, 0);
  for (int n = 0; n < d * d - 1; ++n) {
    if (n < static_cast<int>(outcome.size()) && (outcome[n] & 1)) payload[(2 * n) / 64] |= 1ULL << ((2 * n) % 64);
    if (n < static_cast<int>(erasure.size()) && (erasure[n] & 1))
      payload[(2 * n + 1) / 64] |= 1ULL << ((2 * n + 1) % 64);
  }
  Packet packet{{packet_header(kind, round), false}};
  for (int i = 0; i < beats; ++i) packet.push_back({payload[i], i == beats - 1});
  return packet;
}

Packet make_final_packet(int d, int round, const std::vector<uint8_t> &readout) {
  const int beats = frame_payload_beats(d);
  std::vector<uint64_t> payload(beats, 0);
  for (int q = 0; q < d * d && q < static_cast<int>(readout.size()); ++q)
    if (readout[q] & 1) payload[q / 64] |= 1ULL << (q % 64);
  Packet packet{{packet_header(kPacketFinal, round), false}};
  for (int i = 0; i < beats; ++i) packet.push_back({payload[i], i == beats - 1});
  return packet;
}

Packet make_surgery_stab_packet(int d, int kind, int round, const std::vector<uint8_t> &outcome,
                                const std::vector<uint8_t> &erasure, const std::vector<uint8_t> &strip) {
  const int ancillas = 2 * d * d + d - 1;
  const int beats = surgery_stab_beats(d);
  std::vector<uint64_t> payload(beats + 1, 0);
  for (int n = 0; n < ancillas; ++n) {
    if (n < static_cast<int>(outcome.size()) && (outcome[n] & 1)) payload[(2 * n) / 64] |= 1ULL << ((2 * n) % 64);
    if (n < static_cast<int>(erasure.size()) && (erasure[n] & 1))
      payload[(2 * n + 1) / 64] |= 1ULL << ((2 * n + 1) % 64);
  }
  for (int r = 0; r < d && r < static_cast<int>(strip.size()); ++r)
    if (strip[r] & 1) payload[beats] |= 1ULL << r;
  const int total = kind == kPacketSplit ? beats + 1 : beats;
  Packet packet{{packet_header(kind, round), false}};
  for (int i = 0; i < total; ++i) packet.push_back({payload[i], i == total - 1});
  return packet;
}

Packet make_surgery_final_packet(int d, int round, const std::vector<uint8_t> &readout) {
  const int beats = surgery_readout_beats(d);
  std::vector<uint64_t> payload(beats, 0);
  for (int q = 0; q < 2 * d * d && q < static_cast<int>(readout.size()); ++q)
    if (readout[q] & 1) payload[q / 64] |= 1ULL << (q % 64);
  Packet packet{{packet_header(kPacketFinal, round), false}};
  for (int i = 0; i < beats; ++i) packet.push_back({payload[i], i == beats - 1});
  return packet;
}

Packet make_abort_packet() { return Packet{{packet_header(kPacketAbort, 0), true}}; }

// Model state

struct Model::State {
  enum class Ingress { Header, Payload, Discard, Flush };

  struct History {
    std::vector<std::vector<uint8_t>> events;    // [layer][u * slots + s]
    std::vector<std::vector<uint8_t>> erasures;
    int commit = 0;
  };

  Config cfg;
  bool float_mode = false;
  std::unique_ptr<FloatWeightTable> float_weights;
  std::set<std::tuple<uint32_t, int, int>> watchdog_jobs;
  Counters counters;
  std::vector<Record> records;
  bool tracing = false;
  std::vector<JobTrace> jobs;

  // Experiment
  bool running = false;
  uint32_t seq_next = 0;
  uint32_t seq = 0;
  int next_round = 0;
  int next_window = 0;
  int raw_parity = 0;
  int corr_parity = 0;
  std::vector<uint8_t> last_outcome;  // by ancilla n
  History history[2];

  // Two-patch mode
  std::vector<SurgeryPlaquette> lattice;
  std::vector<uint8_t> modes;         // LayerMode by round
  std::vector<uint8_t> strip_readout;  // by strip row, from the SPLIT packet
  bool merged = false;
  int merge_round = -1;
  int split_round = -1;
  int merged_raw = 0;
  int merged_corr = 0;
  bool merged_sent = false;
  int patch_raw[2] = {0, 0};
  int patch_corr[2] = {0, 0};

  // Ingress packet in progress
  Ingress ingress = Ingress::Header;
  int packet_kind = 0;
  int packet_round = 0;
  int packet_beats = 0;
  int pending_code = 0;
  std::vector<uint64_t> payload;

  explicit State(const Config &config) : cfg(config) {}

  uint32_t record_seq() const { return running ? seq : seq_next; }

  void beat(const Beat &beat);
  int header_error(int kind, int round) const;
  void start_experiment();
  void complete_packet();
  void stabilizer_round();
  void final_round();
  void run_job(int type, int lo, int top, bool last);
  void error(int code, int round);
  void abort();
  void emit(int kind, int type, int round, int code, int outcome = 0, int raw = 0, int corr = 0,
            const std::vector<uint64_t> &payload_beats = {}, int patch = 0);

  int measured_type() const { return cfg.merge_xx ? 0 : 1; }
  Geometry geometry(int type) const {
    if (!cfg.two_patches) return Geometry(cfg.d);
    return Geometry(cfg.d, 2, type == measured_type() ? 0 : 1);
  }
  int qubits() const { return cfg.two_patches ? 2 * cfg.d * cfg.d + cfg.d : cfg.d * cfg.d; }
  int record_beats() const { return cfg.two_patches ? surgery_frame_beats(cfg.d) : frame_payload_beats(cfg.d); }
  int stab_beats() const { return cfg.two_patches ? surgery_stab_beats(cfg.d) : stab_payload_beats(cfg.d); }
  int readout_beats() const { return cfg.two_patches ? surgery_readout_beats(cfg.d) : frame_payload_beats(cfg.d); }
  int cut_patch(int type, int a, int b) const;
  void surgery_round(int kind);
  void surgery_final();
};

// Patch whose logical cut holds local data qubit (a, b) of a type, or -1
int Model::State::cut_patch(int type, int a, int b) const {
  if (!cfg.two_patches) return b == 0 ? 0 : -1;
  const int d = cfg.d;
  if (type == measured_type()) return b == 0 ? 0 : b == d + 1 ? 1 : -1;
  if (b != 0) return -1;
  return a < d ? 0 : 1;
}

void Model::State::emit(int kind, int type, int round, int code, int outcome, int raw, int corr,
                        const std::vector<uint64_t> &payload_beats, int patch) {
  RecordHeader header{kind, type, round, code, static_cast<int>(record_seq() & 0xFFFF), outcome, raw, corr};
  header.patch = patch;
  Record record{encode_header(header)};
  record.insert(record.end(), payload_beats.begin(), payload_beats.end());
  records.push_back(std::move(record));
}

// Ingress

int Model::State::header_error(int kind, int round) const {
  switch (kind) {
    case kPacketAbort:
      return 0;
    case kPacketFirst:
      return (running || round != 0) ? kErrorBadRound : 0;
    case kPacketBulk:
      if (!running) return kErrorNoFirst;
      return (round >= cfg.rounds || round != next_round) ? kErrorBadRound : 0;
    case kPacketFinal:
      if (!running) return kErrorNoFirst;
      if (round != cfg.rounds || next_round != cfg.rounds) return kErrorBadRound;
      return merged ? kErrorBadMerge : 0;
    case kPacketMerge:
    case kPacketSplit:
      if (!cfg.two_patches) return kErrorBadKind;
      if (!running) return kErrorNoFirst;
      if (round >= cfg.rounds || round != next_round) return kErrorBadRound;
      if (kind == kPacketSplit) return merged ? 0 : kErrorBadMerge;
      return (merged || merge_round >= 0 || round > cfg.rounds - 2) ? kErrorBadMerge : 0;
    default:
      return kErrorBadKind;
  }
}

void Model::State::beat(const Beat &beat) {
  switch (ingress) {
    case Ingress::Header: {
      packet_kind = static_cast<int>(beat.data & 0xF);
      packet_round = static_cast<int>((beat.data >> 8) & 0xFFFF);
      const int code = header_error(packet_kind, packet_round);
      if (code != 0) {
        if (beat.last) {
          error(code, packet_round);
        } else {
          pending_code = code;
          ingress = Ingress::Discard;
        }
        return;
      }
      if (packet_kind == kPacketAbort) {
        if (beat.last) {
          abort();
        } else {
          pending_code = kErrorLateTlast;
          ingress = Ingress::Discard;
        }
        return;
      }

      // The FIRST header is accepted at its handshake, before the payload is checked
      if (packet_kind == kPacketFirst) start_experiment();
      packet_beats = packet_kind == kPacketFinal ? readout_beats() : stab_beats() + (packet_kind == kPacketSplit ? 1 : 0);
      payload.clear();
      if (beat.last) {
        error(kErrorEarlyTlast, packet_round);
        return;
      }
      ingress = Ingress::Payload;
      return;
    }
    case Ingress::Payload:
      payload.push_back(beat.data);
      if (static_cast<int>(payload.size()) == packet_beats) {
        if (beat.last) {
          ingress = Ingress::Header;
          complete_packet();
        } else {
          pending_code = kErrorLateTlast;
          ingress = Ingress::Discard;
        }
      } else if (beat.last) {
        ingress = Ingress::Header;
        error(kErrorEarlyTlast, packet_round);
      }
      return;
    case Ingress::Discard:
      if (beat.last) {
        ingress = Ingress::Header;
        error(pending_code, packet_round);
      }
      return;
    case Ingress::Flush:
      if (beat.last) ingress = Ingress::Header;
      return;
  }
}

void Model::State::start_experiment() {
  running = true;
  seq = seq_next++;
  next_round = 0;
  next_window = 0;
  raw_parity = 0;
  corr_parity = 0;
  last_outcome.assign(cfg.d * cfg.d - 1, 0);
  for (History &type_history : history) type_history = History();
  merged = false;
  merge_round = -1;
  split_round = -1;
  merged_raw = 0;
  merged_corr = 0;
  merged_sent = false;
  modes.clear();
  strip_readout.assign(cfg.d, 0);
  for (int patch = 0; patch < 2; ++patch) patch_raw[patch] = patch_corr[patch] = 0;
  if (cfg.two_patches) {
    lattice = surgery_lattice(cfg.d, cfg.merge_xx);
    last_outcome.assign(lattice.size(), 0);
  }
}

void Model::State::complete_packet() {
  ++counters.rounds;
  if (cfg.two_patches && packet_kind == kPacketFinal)
    surgery_final();
  else if (cfg.two_patches)
    surgery_round(packet_kind);
  else if (packet_kind == kPacketFinal)
    final_round();
  else
    stabilizer_round();
}

// Two-patch round: events by the mode of the round, then every window it makes ready
void Model::State::surgery_round(int kind) {
  const int d = cfg.d;
  const int round = next_round;
  int mode = merged ? kModeMerged : kModeSplit;
  if (kind == kPacketMerge) {
    mode = kModeFirstMerged;
    merged = true;
    merge_round = round;
  } else if (kind == kPacketSplit) {
    mode = kModeFirstSplit;
    merged = false;
    split_round = round;
    const int beat = stab_beats();
    for (int r = 0; r < d; ++r) strip_readout[r] = static_cast<uint8_t>((payload[beat] >> r) & 1);
  }
  modes.push_back(static_cast<uint8_t>(mode));
  for (int type = 0; type < 2; ++type) {
    history[type].events.emplace_back(geometry(type).per_layer, 0);
    history[type].erasures.emplace_back(geometry(type).per_layer, 0);
  }

  const bool merged_round = mode == kModeFirstMerged || mode == kModeMerged;
  for (size_t n = 0; n < lattice.size(); ++n) {
    const SurgeryPlaquette &plaquette = lattice[n];
    if (plaquette.patch == 2 && !merged_round) continue;
    const int outcome = static_cast<int>((payload[(2 * n) / 64] >> ((2 * n) % 64)) & 1);
    const int erased = static_cast<int>((payload[(2 * n + 1) / 64] >> ((2 * n + 1) % 64)) & 1);
    int event;
    if (round == 0) {
      event = plaquette.type == cfg.basis ? outcome : 0;
    } else if (plaquette.patch == 2 && mode == kModeFirstMerged) {
      event = 0;
      merged_raw ^= outcome;
    } else {
      event = outcome ^ last_outcome[n];
      if (plaquette.seam_o && mode == kModeFirstSplit)
        for (int q : plaquette.corner)
          if (q >= 2 * d * d) event ^= strip_readout[q - 2 * d * d];
    }
    last_outcome[n] = static_cast<uint8_t>(outcome);
    const int index = plaquette.u * geometry(plaquette.type).slots + plaquette.s;
    history[plaquette.type].events[round][index] = static_cast<uint8_t>(event);
    history[plaquette.type].erasures[round][index] = static_cast<uint8_t>(erased);
    counters.defects += static_cast<uint32_t>(event);
  }
  ++next_round;

  for (;;) {
    const int lo = next_window * d;
    const int top = lo + 2 * d - 1;
    if (top > cfg.rounds - 1 || top > round) break;
    run_job(cfg.basis, lo, top, false);
    run_job(1 - cfg.basis, lo, top, false);
    ++next_window;
  }
}

// Two-patch final layer from the split plaquettes, the raw parities of both cuts, then the last windows
void Model::State::surgery_final() {
  const int d = cfg.d;
  auto readout = [&](int q) { return static_cast<int>((payload[q / 64] >> (q % 64)) & 1); };
  const Geometry basis_geometry = geometry(cfg.basis);

  modes.push_back(kModeSplit);
  History &basis_history = history[cfg.basis];
  basis_history.events.emplace_back(basis_geometry.per_layer, 0);
  basis_history.erasures.emplace_back(basis_geometry.per_layer, 0);
  std::vector<uint8_t> &layer = basis_history.events.back();
  for (size_t n = 0; n < lattice.size(); ++n) {
    const SurgeryPlaquette &plaquette = lattice[n];
    if (plaquette.type != cfg.basis || plaquette.patch == 2) continue;
    int parity = last_outcome[n];
    for (int q : plaquette.split_corner)
      if (q >= 0) parity ^= readout(q);
    layer[plaquette.u * basis_geometry.slots + plaquette.s] = static_cast<uint8_t>(parity);
    counters.defects += static_cast<uint32_t>(parity);
  }

  for (int a = 0; a < basis_geometry.a_limit; ++a)
    for (int b = 0; b < basis_geometry.b_limit; ++b) {
      const int patch = cut_patch(cfg.basis, a, b);
      if (patch < 0) continue;
      int r, c;
      basis_geometry.global(a, b, r, c);
      if (c != d)
        patch_raw[patch] ^= readout(surgery_qubit(d, r, c));
      else if (split_round >= 0)
        patch_raw[patch] ^= strip_readout[r];
    }

  run_job(cfg.basis, history[cfg.basis].commit, cfg.rounds, true);
  run_job(1 - cfg.basis, history[1 - cfg.basis].commit, cfg.rounds - 1, true);
  running = false;
}

// Detection events of one stabilizer round, then every window it makes ready
void Model::State::stabilizer_round() {
  const Geometry geometry(cfg.d);
  const int round = next_round;
  for (History &type_history : history) {
    type_history.events.emplace_back(geometry.per_layer, 0);
    type_history.erasures.emplace_back(geometry.per_layer, 0);
  }

  for (int n = 0; n < geometry.ancillas(); ++n) {
    int type, u, s;
    geometry.ancilla(n, type, u, s);
    const int outcome = static_cast<int>((payload[(2 * n) / 64] >> ((2 * n) % 64)) & 1);
    const int erased = static_cast<int>((payload[(2 * n + 1) / 64] >> ((2 * n + 1) % 64)) & 1);
    int event;
    if (round == 0)
      event = type == cfg.basis ? outcome : 0;
    else
      event = outcome ^ last_outcome[n];
    last_outcome[n] = static_cast<uint8_t>(outcome);
    history[type].events[round][u * geometry.slots + s] = static_cast<uint8_t>(event);
    history[type].erasures[round][u * geometry.slots + s] = static_cast<uint8_t>(erased);
    counters.defects += static_cast<uint32_t>(event);
  }
  ++next_round;

  const int d = cfg.d;
  for (;;) {
    const int lo = next_window * d;
    const int top = lo + 2 * d - 1;
    if (top > cfg.rounds - 1 || top > round) break;
    run_job(cfg.basis, lo, top, false);
    run_job(1 - cfg.basis, lo, top, false);
    ++next_window;
  }
}

// Final layer of the basis type, then both last windows
void Model::State::final_round() {
  const Geometry geometry(cfg.d);
  const int d = cfg.d;
  auto readout = [&](int q) { return static_cast<int>((payload[q / 64] >> (q % 64)) & 1); };

  History &basis_history = history[cfg.basis];
  basis_history.events.emplace_back(geometry.per_layer, 0);
  basis_history.erasures.emplace_back(geometry.per_layer, 0);
  std::vector<uint8_t> &layer = basis_history.events.back();
  for (int n = 0; n < geometry.ancillas(); ++n) {
    int type, u, s;
    geometry.ancilla(n, type, u, s);
    if (type != cfg.basis) continue;
    int parity = last_outcome[n];
    for (int dir = kDirNW; dir <= kDirSE; ++dir) {
      int a, b;
      if (geometry.data_qubit(u, s, dir, a, b)) parity ^= readout(geometry.raster(type, a, b));
    }
    layer[u * geometry.slots + s] = static_cast<uint8_t>(parity);
    counters.defects += static_cast<uint32_t>(parity);
  }

  // Raw parity on the cut b = 0 of the basis type
  raw_parity = 0;
  for (int a = 0; a < d; ++a) raw_parity ^= readout(geometry.raster(cfg.basis, a, 0));

  run_job(cfg.basis, history[cfg.basis].commit, cfg.rounds, true);
  run_job(1 - cfg.basis, history[1 - cfg.basis].commit, cfg.rounds - 1, true);
  running = false;
}

// One job: decode, commit filter, records
void Model::State::run_job(int type, int lo, int top, bool last) {
  const Geometry geometry = this->geometry(type);
  const int d = cfg.d;
  History &type_history = history[type];
  const bool basis = type == cfg.basis;
  const int commit_end = last ? top + 1 : lo + d;

  Window window;
  window.d = d;
  window.type = type;
  window.layers = top - lo + 1;
  window.top_open = !(last && basis);
  window.first = lo == 0;
  window.bottom_open = lo == 0 && !basis;
  window.final = last && basis;
  window.two_patches = cfg.two_patches;
  window.measured = cfg.two_patches && type == measured_type();
  if (cfg.two_patches) window.modes.assign(modes.begin() + lo, modes.begin() + top + 1);
  for (int l = 0; l < window.layers; ++l) {
    const auto &events = type_history.events[lo + l];
    const auto &erasures = type_history.erasures[lo + l];
    window.events.insert(window.events.end(), events.begin(), events.end());
    window.erasures.insert(window.erasures.end(), erasures.begin(), erasures.end());
  }

  std::vector<std::vector<uint8_t>> flips(commit_end - lo, std::vector<uint8_t>(qubits(), 0));
  const bool watchdog = watchdog_jobs.count(std::make_tuple(seq & 0xFFFF, type, lo)) != 0;

  std::vector<Edge> correction;
  if (!watchdog)
    correction = float_mode ? decode_window_float(window, *float_weights).correction
                            : decode_window(window, cfg.weights).correction;
  if (tracing) jobs.push_back(JobTrace{seq, type, lo, last, watchdog, window, correction});

  // A flip in a committed round, with the cut parities and the merge's seam columns
  auto flip = [&](int round, int a, int b) {
    flips[round - lo][geometry.raster(type, a, b)] ^= 1;
    const int patch = cut_patch(type, a, b);
    if (basis && patch >= 0) {
      if (cfg.two_patches)
        patch_corr[patch] ^= 1;
      else
        corr_parity ^= 1;
    }
    if (window.measured && (merge_round < 0 || round < merge_round)) {
      int r, c;
      geometry.global(a, b, r, c);
      if (c == d - 1 || c == d + 1) merged_corr ^= 1;
    }
  };
  auto toggle = [&](int row, int slot) { type_history.events[commit_end][row * geometry.slots + slot] ^= 1; };

  // Commit filter
  for (const Edge &edge : correction) {
    int fl = 0, fu = 0, fs = 0;
    BoundaryKind kind = kNotBoundary;
    neighbour_kind(window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, kind);
    // Bottom- and merge-boundary edges named from above have their lower layer one below
    const bool below = edge.boundary && (edge.dir == kDirDN || edge.dir == kDirDNW || edge.dir == kDirDNE);
    const int lower = lo + edge.layer - (below ? 1 : 0);
    if (lower >= commit_end) continue;
    if (kind == kBoundaryMerge) merged_corr ^= 1;
    int a, b;
    switch (edge.dir) {
      case kDirNW: case kDirNE: case kDirSW: case kDirSE:
        geometry.data_qubit(edge.row, edge.slot, edge.dir, a, b);
        flip(lower, a, b);
        break;
      case kDirUP:
        if (!edge.boundary && lower + 1 == commit_end) toggle(edge.row, edge.slot);
        break;
      case kDirDN:
        // Only boundary edges keep this code
        if (lower + 1 == commit_end) toggle(edge.row, edge.slot);
        break;
      case kDirDNW: case kDirDNE:
        // Only bottom- and merge-boundary edges keep these codes
        geometry.data_qubit(edge.row, edge.slot, edge.dir, a, b);
        flip(lower, a, b);
        if (lower + 1 == commit_end) toggle(edge.row, edge.slot);
        break;
      case kDirUSW: case kDirUSE:
        geometry.data_qubit(edge.row, edge.slot, edge.dir, a, b);
        flip(lower, a, b);
        if (!edge.boundary && lower + 1 == commit_end) toggle(fu, fs);
        break;
      default:
        break;
    }
  }

  if (window.measured && merge_round >= 0 && !merged_sent && merge_round < commit_end) {
    merged_sent = true;
    emit(kRecordMerged, type, merge_round, 0, merged_raw ^ merged_corr, merged_raw, merged_corr);
  }

  if (last && basis && cfg.two_patches)
    for (int patch = 0; patch < 2; ++patch)
      emit(kRecordLogical, cfg.basis, cfg.rounds, 0, patch_raw[patch] ^ patch_corr[patch], patch_raw[patch],
           patch_corr[patch], {}, patch);

  if (last && basis && !cfg.two_patches)
    emit(kRecordLogical, cfg.basis, cfg.rounds, 0, raw_parity ^ corr_parity, raw_parity, corr_parity);

  for (int round = lo; round < commit_end; ++round) {
    std::vector<uint64_t> beats(record_beats(), 0);
    for (int q = 0; q < qubits(); ++q)
      if (flips[round - lo][q]) beats[q / 64] |= 1ULL << (q % 64);
    emit(kRecordFrame, type, round, 0, 0, 0, 0, beats);
  }

  if (watchdog) {
    ++counters.errors;
    emit(kRecordError, 0, lo, kErrorWatchdog);
  }
  type_history.commit = commit_end;
  ++counters.windows;
}

// Errors and abort

void Model::State::error(int code, int round) {
  ++counters.errors;
  emit(kRecordError, 0, round, code);
  abort();
}

void Model::State::abort() {
  ++counters.aborts;
  emit(kRecordAbort, 0, running ? next_round : 0, 0);
  running = false;
  for (History &type_history : history) type_history = History();
}

// Model

Model::Model(const Config &cfg) : state_(new State(cfg)) {}

Model::~Model() = default;

void Model::push(const Packet &p) {
  for (const Beat &beat : p) state_->beat(beat);
}

std::vector<Record> Model::take_records() {
  std::vector<Record> records;
  records.swap(state_->records);
  return records;
}

Config &Model::config() { return state_->cfg; }

void Model::use_float_weights(const FloatWeightTable &weights) {
  state_->float_weights.reset(new FloatWeightTable(weights));
  state_->float_mode = true;
}

void Model::use_integer_weights() { state_->float_mode = false; }

void Model::mark_watchdog(uint32_t seq, int type, int first_round) {
  state_->watchdog_jobs.insert(std::make_tuple(seq & 0xFFFF, type, first_round));
}

void Model::soft_reset() {
  state_->running = false;
  if (state_->ingress != State::Ingress::Header) state_->ingress = State::Ingress::Flush;
  for (State::History &type_history : state_->history) type_history = State::History();
}

void Model::trace_jobs(bool on) { state_->tracing = on; }

std::vector<JobTrace> Model::take_jobs() {
  std::vector<JobTrace> jobs;
  jobs.swap(state_->jobs);
  return jobs;
}

bool Model::experiment_running() const { return state_->running; }

const Counters &Model::counters() const { return state_->counters; }

}  // namespace mq
