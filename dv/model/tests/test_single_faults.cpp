// Every single data, measurement and readout fault decodes with no logical error at d = 3 and 5
#include "../../sampler/mq_weights.h"
#include "mq_check.h"

using namespace mq;

namespace {

// Residual of the basis type after correction: zero syndrome and even on the cut
void check_shot(Check &check, int d, int basis, int rounds, const std::vector<Fault> &faults, int logical,
                const std::vector<Record> &records, uint32_t seq, const std::string &label) {
  std::vector<uint8_t> residual(d * d, 0);
  int next_round[2] = {0, 0};
  int logicals = 0;

  // A measurement error away from the space boundary must not flip any qubit of the other type. Next to
  // the boundary the tie goes to the space edge, whose code is lower than DN and UP.
  const Geometry geometry(d);
  bool measurement_only = !faults.empty();
  for (const Fault &fault : faults) {
    int type = -1, u = 0, s = 0;
    if (fault.kind == Fault::Measure) geometry.ancilla(fault.index, type, u, s);
    const int v = geometry.column(u, s);
    measurement_only = measurement_only && type == 1 - basis && v != 1 && v != d - 1;
  }

  for (const Record &record : records) {
    const RecordHeader header = decode_header(record[0]);
    if (static_cast<uint32_t>(header.seq) != (seq & 0xFFFF)) check.fail(format(label, ": SEQ ", header.seq));
    if (header.kind == kRecordLogical) {
      ++logicals;
      if (header.outcome != logical) check.fail(format(label, ": logical error"));
      if (header.outcome != (header.raw ^ header.corr)) check.fail(format(label, ": OUTCOME is not RAW xor CORR"));
      if (next_round[basis] == rounds + 1) check.fail(format(label, ": LOGICAL after the last window's records"));
      continue;
    }
    if (header.kind != kRecordFrame) {
      check.fail(format(label, ": unexpected record ", describe(record)));
      continue;
    }
    if (header.round != next_round[header.type]) check.fail(format(label, ": FRAME round out of order"));
    next_round[header.type] = header.round + 1;
    if (static_cast<int>(record.size()) != 1 + frame_payload_beats(d)) check.fail(format(label, ": FRAME length"));
    if (header.type != basis) {
      if (measurement_only)
        for (int beat = 1; beat < static_cast<int>(record.size()); ++beat)
          if (record[beat]) check.fail(format(label, ": other type's FRAME flip in round ", header.round));
      continue;
    }
    for (int q = 0; q < d * d; ++q) residual[q] ^= static_cast<uint8_t>((record[1 + q / 64] >> (q % 64)) & 1);
  }
  if (logicals != 1) check.fail(format(label, ": ", logicals, " LOGICAL records"));
  if (next_round[basis] != rounds + 1 || next_round[1 - basis] != rounds)
    check.fail(format(label, ": missing FRAME records"));

  for (const Fault &fault : faults) {
    const bool seen = fault.kind == Fault::Readout || (basis == 0 ? fault.kind == Fault::DataZ : fault.kind == Fault::DataX);
    if (seen) residual[fault.index] ^= 1;
  }
  for (const Plaquette &plaquette : plaquettes(d)) {
    if (plaquette.type != basis) continue;
    int parity = 0;
    for (int q : plaquette.corner)
      if (q >= 0) parity ^= residual[q];
    if (parity) check.fail(format(label, ": residual has a syndrome"));
  }
  int cut = 0;
  for (int q : logical_cut(d, basis)) cut ^= residual[q];
  if (cut) check.fail(format(label, ": residual is a logical operator"));
}

}  // namespace

int main() {
  Check check("model_single_faults");
  int shots = 0;

  for (int d : {3, 5})
    for (int basis : {0, 1})
      for (int weighted : {0, 1}) {
        const int rounds = 3 * d + 1;
        Config config;
        config.d = d;
        config.rounds = rounds;
        config.basis = basis;
        config.backlog_limit = d;
        if (weighted) config.weights = integer_weights(edge_probabilities(d, basis, Noise::Phenomenological, 0.01), d);
        Model model(config);
        uint32_t seq = 0;

        std::vector<std::pair<std::vector<Fault>, std::string>> cases;
        for (int q = 0; q < d * d; ++q) {
          for (int round = 0; round <= rounds; ++round) {
            cases.push_back({{{Fault::DataX, round, q}}, format("X on ", q, " before round ", round)});
            cases.push_back({{{Fault::DataZ, round, q}}, format("Z on ", q, " before round ", round)});
          }
          cases.push_back({{{Fault::Readout, rounds, q}}, format("readout of ", q)});
        }
        for (int n = 0; n < d * d - 1; ++n)
          for (int round = 0; round < rounds; ++round)
            cases.push_back({{{Fault::Measure, round, n}}, format("measurement of ", n, " in round ", round)});

        for (const auto &entry : cases) {
          const int logical = shots % 2;
          const Shot shot = shot_from_faults(d, basis, rounds, entry.first, logical);
          const std::vector<Record> records = run_shot(model, d, shot);
          const std::string label = format("d ", d, " basis ", basis, weighted ? " weighted " : " unit ", entry.second);
          check_shot(check, d, basis, rounds, entry.first, logical, records, seq++, label);
          ++shots;
        }
      }

  if (shots == 0) check.fail("no shots");
  return check.finish();
}
