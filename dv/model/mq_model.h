// Transaction-level reference model of the decoder block
#ifndef MQ_MODEL_H
#define MQ_MODEL_H

#include <cstdint>
#include <memory>
#include <vector>

#include "mq_graph.h"

namespace mq {

struct Config {
  int d = 3;
  int rounds = 6;
  int basis = 0;
  int backlog_limit = 3;
  uint32_t watchdog = 0x40000;
  bool two_patches = false;  // MERGE_CFG.TWO_PATCHES of the lsx build
  int merge_xx = 0;          // MERGE_CFG.XX: 1 XX merge (M is X), 0 ZZ merge (M is Z)
  WeightTable weights;
};

struct Beat {
  uint64_t data;
  bool last;
};
using Packet = std::vector<Beat>;
using Record = std::vector<uint64_t>;  // header beat first, then payload beats

// Ingress packet kinds
enum PacketKind {
  kPacketFirst = 0, kPacketBulk = 1, kPacketFinal = 2,
  kPacketMerge = 3, kPacketSplit = 4, kPacketAbort = 5
};

// Record kinds and error codes
enum RecordKind { kRecordFrame = 1, kRecordLogical = 2, kRecordAbort = 3, kRecordError = 4, kRecordMerged = 5 };
enum ErrorCode {
  kErrorEarlyTlast = 1, kErrorLateTlast = 2, kErrorBadKind = 3,
  kErrorBadRound = 4, kErrorNoFirst = 5, kErrorWatchdog = 6, kErrorBadMerge = 7
};

// Record header fields
struct RecordHeader {
  int kind, type, round, code, seq, outcome, raw, corr;
  int patch = 0;  // LOGICAL in two-patch mode: 0 A, 1 B
};
RecordHeader decode_header(uint64_t beat);
uint64_t encode_header(const RecordHeader &header);

// Event counters as the block would show them with no preemption
struct Counters {
  uint32_t rounds = 0, defects = 0, windows = 0, errors = 0, aborts = 0;
};

// One decoded job, kept when tracing is on
struct JobTrace {
  uint32_t seq;
  int type;
  int first_round;
  bool last;
  bool watchdog;
  Window window;                 // events after the carried toggles
  std::vector<Edge> correction;  // canonical, before the commit filter
};

class Model {
 public:
  explicit Model(const Config &cfg);
  ~Model();

  void push(const Packet &p);          // one ingress packet, in arrival order (also malformed ones)
  std::vector<Record> take_records();  // every record due after the packets pushed so far

  // Between experiments only: the block refuses configuration writes while busy
  Config &config();
  // Decode with real weights instead of the 4-bit table (accuracy comparison)
  void use_float_weights(const FloatWeightTable &weights);
  void use_integer_weights();

  // Watchdog hook: the job of this experiment (SEQ), type and first round ends by watchdog.
  // It commits its rounds with no flips and no toggles, and an ERROR record follows its FRAME records.
  void mark_watchdog(uint32_t seq, int type, int first_round);

  // Soft reset: drops the experiment in progress and any partial packet, sends no record
  void soft_reset();

  void trace_jobs(bool on);
  std::vector<JobTrace> take_jobs();

  bool experiment_running() const;
  const Counters &counters() const;

 private:
  struct State;
  std::unique_ptr<State> state_;
};

Packet make_stab_packet(int d, int kind, int round, const std::vector<uint8_t> &outcome,
                        const std::vector<uint8_t> &erasure);  // by ancilla index n
Packet make_final_packet(int d, int round, const std::vector<uint8_t> &readout);  // by data qubit q
Packet make_abort_packet();

int stab_payload_beats(int d);   // ceil((d * d - 1) / 32)
int frame_payload_beats(int d);  // ceil(d * d / 64), also the readout payload

// Two-patch mode: stabilizer packets by ancilla n of surgery_lattice(), the SPLIT packet with the strip
// readout (bit r for strip qubit (r, d)) in one more beat, FINAL with the 2d^2 patch qubits
Packet make_surgery_stab_packet(int d, int kind, int round, const std::vector<uint8_t> &outcome,
                                const std::vector<uint8_t> &erasure, const std::vector<uint8_t> &strip = {});
Packet make_surgery_final_packet(int d, int round, const std::vector<uint8_t> &readout);
int surgery_stab_beats(int d);     // ceil((2d^2 + d - 1) / 32), without the SPLIT packet's strip beat
int surgery_readout_beats(int d);  // ceil(2d^2 / 64)
int surgery_frame_beats(int d);    // ceil((2d^2 + d) / 64)

}  // namespace mq

#endif
