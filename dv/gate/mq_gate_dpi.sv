// The harness defines the phase monitor's DPI call, which a netlist build has no monitor to declare
import "DPI-C" function void mq_phase_event(
  input int code,
  input int job,
  input int value
);
