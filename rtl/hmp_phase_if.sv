interface hmp_phase_if (
    input logic clk,
    input logic rst_n
);

  logic start;
  logic done;
  logic reject;
  hmp_pkg::reject_e reason;
  logic abort;
  logic abort_ack;

  // swap grant, used by the build phase only
  logic grant;
  logic swapped;

  modport sequencer(
      output start,
      input done,
      input reject,
      input reason,
      output abort,
      input abort_ack,
      output grant,
      input swapped
  );
  modport phase(
      input start,
      output done,
      output reject,
      output reason,
      input abort,
      output abort_ack,
      input grant,
      output swapped
  );
  modport monitor(
      input clk,
      input rst_n,
      input start,
      input done,
      input reject,
      input reason,
      input abort,
      input abort_ack,
      input grant,
      input swapped
  );

endinterface
