// Ingress row words of one type, written at the two head rows and moved by rotation
module mq_ingress_ring #(
    parameter ROWS   = 18,
    parameter SLOTS  = 8,
    parameter SLOT_W = 3
) (
    clk,
    write_valid,
    write_head,
    write_slot,
    write_outcome,
    write_erasure,
    rotate,
    retire,
    head_outcomes,
    head_erasures,
    head_previous
);

  localparam WORDS_W = ROWS * SLOTS;
  localparam HEADS_W = 2 * SLOTS;

  input wire clk;
  input wire write_valid;
  input wire write_head;
  input wire [SLOT_W-1:0] write_slot;
  input wire write_outcome;
  input wire write_erasure;
  input wire rotate;
  input wire retire;
  output wire [HEADS_W-1:0] head_outcomes;
  output wire [HEADS_W-1:0] head_erasures;
  output wire [HEADS_W-1:0] head_previous;

  reg  [WORDS_W-1:0] outcome_reg;
  reg  [WORDS_W-1:0] erasure_reg;
  reg  [WORDS_W-1:0] previous_reg;

  // Head write
  wire [HEADS_W-1:0] write_mask;

  genvar gh;
  genvar gs;
  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_head
      for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot
        assign write_mask[gh*SLOTS+gs] = write_valid && (write_head == gh) && (write_slot == gs);
      end
    end
  endgenerate

  wire [HEADS_W-1:0] outcome_heads = (outcome_reg[HEADS_W-1:0] & ~write_mask) | ({HEADS_W{write_outcome}} & write_mask);
  wire [HEADS_W-1:0] erasure_heads = (erasure_reg[HEADS_W-1:0] & ~write_mask) | ({HEADS_W{write_erasure}} & write_mask);
  wire [HEADS_W-1:0] previous_heads = retire ? outcome_heads : previous_reg[HEADS_W-1:0];

  // Rotation
  always @(posedge clk) begin
    if (rotate) begin
      outcome_reg  <= {outcome_heads, outcome_reg[WORDS_W-1:HEADS_W]};
      erasure_reg  <= {erasure_heads, erasure_reg[WORDS_W-1:HEADS_W]};
      previous_reg <= {previous_heads, previous_reg[WORDS_W-1:HEADS_W]};
    end else begin
      outcome_reg[HEADS_W-1:0] <= outcome_heads;
      erasure_reg[HEADS_W-1:0] <= erasure_heads;
    end
  end

  assign head_outcomes = outcome_reg[HEADS_W-1:0];
  assign head_erasures = erasure_reg[HEADS_W-1:0];
  assign head_previous = previous_reg[HEADS_W-1:0];

endmodule
