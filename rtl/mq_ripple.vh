// Ripple-carry sums of up to 32 bits, included inside a module

// The flow maps every adder to a parallel-prefix tree, which a counter with
// the whole cycle to settle does not need. Callers zero-extend narrower
// operands, and the zero upper bits fold away in synthesis.

/* verilator lint_off UNUSEDSIGNAL */

// left + right + carry_in, with the carry out in bit 32
function automatic [32:0] mq_ripple_add;
  input [31:0] f_left;
  input [31:0] f_right;
  input f_carry_in;
  reg f_carry;
  integer f_bit;
  begin
    mq_ripple_add = 33'd0;
    f_carry = f_carry_in;
    for (f_bit = 0; f_bit < 32; f_bit = f_bit + 1) begin
      mq_ripple_add[f_bit] = f_left[f_bit] ^ f_right[f_bit] ^ f_carry;
      f_carry = (f_left[f_bit] & f_right[f_bit]) | (f_carry & (f_left[f_bit] ^ f_right[f_bit]));
    end
    mq_ripple_add[32] = f_carry;
  end
endfunction

// left - right, with no borrow in bit 32 when left >= right
function automatic [32:0] mq_ripple_sub;
  input [31:0] f_left;
  input [31:0] f_right;
  begin
    mq_ripple_sub = mq_ripple_add(f_left, ~f_right, 1'b1);
  end
endfunction

// count + step, where step is 0 or 1
function automatic [31:0] mq_ripple_step;
  input [31:0] f_count;
  input f_step;
  reg f_carry;
  integer f_bit;
  begin
    f_carry = f_step;
    for (f_bit = 0; f_bit < 32; f_bit = f_bit + 1) begin
      mq_ripple_step[f_bit] = f_count[f_bit] ^ f_carry;
      f_carry = f_count[f_bit] & f_carry;
    end
  end
endfunction

/* verilator lint_on UNUSEDSIGNAL */
