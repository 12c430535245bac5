// Ingress error cases, aborts, SEQ numbering and the watchdog hook
#include "mq_check.h"

using namespace mq;

namespace {

struct Expect {
  int kind, type, round, code, seq;
};

constexpr int F = kRecordFrame, L = kRecordLogical, A = kRecordAbort, E = kRecordError;

void compare(Check &check, const std::string &label, const std::vector<Record> &records,
             const std::vector<Expect> &expected) {
  if (records.size() != expected.size()) {
    std::string got;
    for (const Record &record : records) got += describe(record) + " ";
    check.fail(format(label, ": ", records.size(), " records instead of ", expected.size(), ": ", got));
    return;
  }
  for (size_t i = 0; i < records.size(); ++i) {
    const RecordHeader header = decode_header(records[i][0]);
    const Expect &want = expected[i];
    const bool type_matters = want.kind == F || want.kind == L;
    if (header.kind != want.kind || (type_matters && header.type != want.type) || header.round != want.round ||
        header.code != want.code || header.seq != want.seq)
      check.fail(format(label, ": record ", i, " is ", describe(records[i]), ", expected kind ", want.kind, " round ",
                        want.round, " code ", want.code, " seq ", want.seq));
    const size_t length = want.kind == F ? 1 + frame_payload_beats(3) : 1;
    if (records[i].size() != length) check.fail(format(label, ": record ", i, " has ", records[i].size(), " beats"));
    if ((records[i][0] >> 51) != 0 || ((records[i][0] >> 5) & 7) != 0)
      check.fail(format(label, ": reserved header bits set"));
  }
}

// Quiet rounds at d = 3
Packet round_packet(int kind, int round) {
  return make_stab_packet(3, kind, round, std::vector<uint8_t>(8, 0), std::vector<uint8_t>(8, 0));
}
Packet final_packet(int round) { return make_final_packet(3, round, std::vector<uint8_t>(9, 0)); }
Packet header_only(int kind, int round, bool last) {
  return Packet{{static_cast<uint64_t>(kind) | (static_cast<uint64_t>(round) << 8), last}};
}

Model fresh() {
  Config config;  // d = 3, R = 6, X basis
  return Model(config);
}

void push_rounds(Model &model, int first, int last) {
  for (int round = first; round <= last; ++round)
    model.push(round_packet(round == 0 ? kPacketFirst : kPacketBulk, round));
}

// Records of one whole quiet experiment at d = 3, R = 6, X basis
std::vector<Expect> quiet_experiment(int seq) {
  std::vector<Expect> records;
  for (int type : {0, 1})
    for (int round = 0; round < 3; ++round) records.push_back({F, type, round, 0, seq});
  records.push_back({L, 0, 6, 0, seq});
  for (int round = 3; round <= 6; ++round) records.push_back({F, 0, round, 0, seq});
  for (int round = 3; round <= 5; ++round) records.push_back({F, 1, round, 0, seq});
  return records;
}

}  // namespace

int main() {
  Check check("model_ingress_errors");

  {
    Model model = fresh();
    push_rounds(model, 0, 5);
    model.push(final_packet(6));
    compare(check, "quiet experiment", model.take_records(), quiet_experiment(0));
    push_rounds(model, 0, 5);
    model.push(final_packet(6));
    compare(check, "second experiment", model.take_records(), quiet_experiment(1));
  }
  {
    Model model = fresh();
    model.push(make_abort_packet());
    compare(check, "abort with no experiment", model.take_records(), {{A, 0, 0, 0, 0}});
  }
  {
    Model model = fresh();
    model.push(round_packet(kPacketBulk, 1));
    model.push(final_packet(6));
    compare(check, "no first", model.take_records(),
            {{E, 0, 1, kErrorNoFirst, 0}, {A, 0, 0, 0, 0}, {E, 0, 6, kErrorNoFirst, 0}, {A, 0, 0, 0, 0}});
  }
  {
    Model model = fresh();
    push_rounds(model, 0, 1);
    model.push(round_packet(kPacketBulk, 3));
    compare(check, "round out of order", model.take_records(), {{E, 0, 3, kErrorBadRound, 0}, {A, 0, 2, 0, 0}});
    push_rounds(model, 0, 0);
    model.push(round_packet(kPacketFirst, 0));
    compare(check, "first during an experiment", model.take_records(),
            {{E, 0, 0, kErrorBadRound, 1}, {A, 0, 1, 0, 1}});
    model.push(round_packet(kPacketFirst, 2));
    compare(check, "first with round 2", model.take_records(), {{E, 0, 2, kErrorBadRound, 2}, {A, 0, 0, 0, 2}});
  }
  {
    Model model = fresh();
    push_rounds(model, 0, 5);
    model.push(round_packet(kPacketBulk, 6));
    std::vector<Expect> expected;
    for (int type : {0, 1})
      for (int round = 0; round < 3; ++round) expected.push_back({F, type, round, 0, 0});
    expected.push_back({E, 0, 6, kErrorBadRound, 0});
    expected.push_back({A, 0, 6, 0, 0});
    compare(check, "bulk at R", model.take_records(), expected);
  }
  {
    Model model = fresh();
    push_rounds(model, 0, 3);
    model.push(final_packet(6));
    compare(check, "final too early", model.take_records(), {{E, 0, 6, kErrorBadRound, 0}, {A, 0, 4, 0, 0}});
    push_rounds(model, 0, 3);
    model.push(final_packet(4));
    compare(check, "final not at R", model.take_records(), {{E, 0, 4, kErrorBadRound, 1}, {A, 0, 4, 0, 1}});
  }
  {
    Model model = fresh();
    push_rounds(model, 0, 1);
    model.push(header_only(kPacketBulk, 2, true));
    compare(check, "early tlast on header", model.take_records(), {{E, 0, 2, kErrorEarlyTlast, 0}, {A, 0, 2, 0, 0}});

    // d = 7 has two payload beats
    Config config;
    config.d = 7;
    config.rounds = 20;
    Model wide(config);
    Packet packet = make_stab_packet(7, kPacketFirst, 0, {}, {});
    packet[1].last = true;
    packet.pop_back();
    wide.push(packet);
    compare(check, "early tlast in payload", wide.take_records(), {{E, 0, 0, kErrorEarlyTlast, 0}, {A, 0, 0, 0, 0}});
    wide.push(make_stab_packet(7, kPacketFirst, 0, {}, {}));
    wide.push(make_abort_packet());
    compare(check, "seq after a broken first", wide.take_records(), {{A, 0, 1, 0, 1}});
  }
  {
    Model model = fresh();
    push_rounds(model, 0, 1);
    Packet packet = round_packet(kPacketBulk, 2);
    packet.back().last = false;
    packet.push_back({0, false});
    packet.push_back({0, true});
    model.push(packet);
    compare(check, "late tlast", model.take_records(), {{E, 0, 2, kErrorLateTlast, 0}, {A, 0, 2, 0, 0}});

    // A packet split over two pushes, then normal operation resumes
    Packet head = round_packet(kPacketFirst, 0);
    head.back().last = false;
    model.push(head);
    compare(check, "late tlast, no tlast yet", model.take_records(), {});
    model.push(Packet{{0, false}, {0, true}});
    compare(check, "late tlast across pushes", model.take_records(),
            {{E, 0, 0, kErrorLateTlast, 1}, {A, 0, 0, 0, 1}});
    push_rounds(model, 0, 5);
    model.push(final_packet(6));
    compare(check, "experiment after late tlast", model.take_records(), quiet_experiment(2));
  }
  {
    Model model = fresh();
    push_rounds(model, 0, 0);
    for (int kind : {3, 4, 6, 15}) {
      model.push(round_packet(kind, 1));
      model.push(header_only(kind, 7, true));
    }
    compare(check, "bad kind", model.take_records(),
            {{E, 0, 1, kErrorBadKind, 0}, {A, 0, 1, 0, 0}, {E, 0, 7, kErrorBadKind, 1}, {A, 0, 0, 0, 1},
             {E, 0, 1, kErrorBadKind, 1}, {A, 0, 0, 0, 1}, {E, 0, 7, kErrorBadKind, 1}, {A, 0, 0, 0, 1},
             {E, 0, 1, kErrorBadKind, 1}, {A, 0, 0, 0, 1}, {E, 0, 7, kErrorBadKind, 1}, {A, 0, 0, 0, 1},
             {E, 0, 1, kErrorBadKind, 1}, {A, 0, 0, 0, 1}, {E, 0, 7, kErrorBadKind, 1}, {A, 0, 0, 0, 1}});
  }
  {
    Model model = fresh();
    push_rounds(model, 0, 2);
    model.push(make_abort_packet());
    compare(check, "abort packet", model.take_records(), {{A, 0, 3, 0, 0}});
    push_rounds(model, 0, 2);
    model.push(header_only(kPacketAbort, 0, false));
    model.push(Packet{{0, true}});
    compare(check, "abort packet with payload", model.take_records(),
            {{E, 0, 0, kErrorLateTlast, 1}, {A, 0, 3, 0, 1}});
  }
  {
    // The watchdog ends the X job of window 0 and the Z job of the last window
    Model model = fresh();
    model.mark_watchdog(0, 0, 0);
    model.mark_watchdog(0, 1, 3);
    std::vector<uint8_t> outcome(8, 0);
    outcome[0] = 1;  // X plaquette (0, 2) from round 1 on
    model.push(make_stab_packet(3, kPacketFirst, 0, std::vector<uint8_t>(8, 0), std::vector<uint8_t>(8, 0)));
    for (int round = 1; round < 6; ++round)
      model.push(make_stab_packet(3, kPacketBulk, round, outcome, std::vector<uint8_t>(8, 0)));
    std::vector<uint8_t> readout(9, 0);
    readout[1] = 1;
    model.push(make_final_packet(3, 6, readout));
    const std::vector<Record> records = model.take_records();
    std::vector<Expect> expected;
    for (int round = 0; round < 3; ++round) expected.push_back({F, 0, round, 0, 0});
    expected.push_back({E, 0, 0, kErrorWatchdog, 0});
    for (int round = 0; round < 3; ++round) expected.push_back({F, 1, round, 0, 0});
    expected.push_back({L, 0, 6, 0, 0});
    for (int round = 3; round <= 6; ++round) expected.push_back({F, 0, round, 0, 0});
    for (int round = 3; round <= 5; ++round) expected.push_back({F, 1, round, 0, 0});
    expected.push_back({E, 0, 3, kErrorWatchdog, 0});
    compare(check, "watchdog", records, expected);
    for (size_t i = 0; i < records.size() && i < 3; ++i)
      if (records[i][1] != 0) check.fail("watchdog job committed flips");
    if (model.counters().errors != 2 || model.counters().aborts != 0) check.fail("watchdog counters");
  }

  return check.finish();
}
