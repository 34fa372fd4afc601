// serial cordic, one iteration a cycle, rotation or vectoring
module enm_fe_cordic
  import enm_fe_pkg::*;
#(
    parameter int unsigned DataW = 18,
    parameter bit Vectoring = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic signed [DataW-1:0] x_in,
    input logic signed [DataW-1:0] y_in,
    input logic [PhaseW-1:0] angle,
    output logic busy,
    output logic done,
    output logic signed [DataW+1:0] x_out,
    output logic signed [DataW+1:0] y_out
);

  localparam int unsigned WideW = DataW + 2;
  localparam int unsigned IterW = $clog2(CordicIters + 1);

  localparam int unsigned HalfW = PhaseW / 2;

  logic signed [WideW-1:0] x_q;
  logic signed [WideW-1:0] y_q;
  logic [HalfW-1:0] z_low_q;
  logic [HalfW-1:0] z_high_q;
  logic z_carry_q;
  logic [IterW-1:0] iter_q;
  logic [PhaseW-1:0] step_angle_q;
  logic [PhaseW-1:0] step_negated_q;
  logic run_q;

  // The one-hot shift select is held twice, one copy for each shifter, kept apart by the
  // attribute so that each select bit drives only one word.
  (* keep *) logic [CordicIters-1:0] x_sel_q;
  (* keep *) logic [CordicIters-1:0] y_sel_q;

  logic signed [WideW-1:0] x_load;
  logic signed [WideW-1:0] y_load;
  logic signed [PhaseW-1:0] z_load;
  logic flip;

  logic signed [WideW-1:0] x_shift;
  logic signed [WideW-1:0] y_shift;
  logic [IterW-2:0] next_iter;
  logic turn_up;

  // fold into the right half plane
  if (Vectoring) begin : g_fold_vector
    assign flip = x_in[DataW-1];
  end else begin : g_fold_rotate
    assign flip = angle[PhaseW-1] ^ angle[PhaseW-2];
  end

  assign x_load = flip ? -WideW'(x_in) : WideW'(x_in);
  assign y_load = flip ? -WideW'(y_in) : WideW'(y_in);
  assign z_load = flip ? $signed(angle - 32'h8000_0000) : $signed(angle);

  // shift select and table angle come from registers, so an iteration is one add
  always_comb begin
    x_shift = '0;
    y_shift = '0;
    for (int unsigned i = 0; i < CordicIters; i++) begin
      if (x_sel_q[i]) begin
        x_shift = x_shift | (x_q >>> i);
      end
      if (y_sel_q[i]) begin
        y_shift = y_shift | (y_q >>> i);
      end
    end
  end

  assign next_iter = iter_q[IterW-2:0] + 1'b1;

  always_ff @(posedge clk) begin
    if (start) begin
      x_sel_q        <= CordicIters'(1);
      y_sel_q        <= CordicIters'(1);
      step_angle_q   <= enm_fe_tables_pkg::CordicAtan[0];
      step_negated_q <= -enm_fe_tables_pkg::CordicAtan[0];
    end else if (run_q) begin
      x_sel_q        <= x_sel_q << 1;
      y_sel_q        <= y_sel_q << 1;
      step_angle_q   <= enm_fe_tables_pkg::CordicAtan[next_iter];
      step_negated_q <= -enm_fe_tables_pkg::CordicAtan[next_iter];
    end
  end

  // z is held as two halves and the carry between them, so an iteration adds 16 bits. Its
  // sign is registered with it, taking the pending carry into account with a compare, so the
  // direction of the next iteration comes from a register.
  logic [  HalfW:0] z_low_sum;
  logic [HalfW-1:0] z_high_sum;

  if (Vectoring) begin : g_dir_vector
    assign turn_up = y_q[WideW-1];
  end else begin : g_dir_rotate
    logic z_negative_q;

    always_ff @(posedge clk) begin
      if (start) begin
        z_negative_q <= z_load[PhaseW-1];
      end else if (run_q) begin
        z_negative_q <= z_high_sum[HalfW-1] ^ (z_low_sum[HalfW] && (&z_high_sum[HalfW-2:0]));
      end
    end

    assign turn_up = !z_negative_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      iter_q <= '0;
    end else if (start) begin
      run_q  <= 1'b1;
      iter_q <= '0;
    end else if (run_q) begin
      iter_q <= iter_q + 1'b1;
      if (iter_q == IterW'(CordicIters - 1)) begin
        run_q <= 1'b0;
      end
    end
  end

  // datapath, both directions formed and the sign choosing between them last
  localparam int unsigned LowW = WideW / 2;
  localparam int unsigned HighW = WideW - LowW;
  localparam int unsigned Adders = 4;
  localparam int unsigned AddXUp = 0;
  localparam int unsigned AddXDown = 1;
  localparam int unsigned AddYUp = 2;
  localparam int unsigned AddYDown = 3;

  logic [WideW-1:0] add_a[Adders];
  logic [WideW-1:0] add_b[Adders];
  logic add_carry[Adders];
  logic [WideW-1:0] add_sum[Adders];
  logic [PhaseW-1:0] z_addend;

  assign add_a[AddXUp] = x_q;
  assign add_b[AddXUp] = ~y_shift;
  assign add_carry[AddXUp] = 1'b1;
  assign add_a[AddXDown] = x_q;
  assign add_b[AddXDown] = y_shift;
  assign add_carry[AddXDown] = 1'b0;
  assign add_a[AddYUp] = y_q;
  assign add_b[AddYUp] = x_shift;
  assign add_carry[AddYUp] = 1'b0;
  assign add_a[AddYDown] = y_q;
  assign add_b[AddYDown] = ~x_shift;
  assign add_carry[AddYDown] = 1'b1;

  // Each add is split into carry-select halves, and the nets are kept so that synthesis
  // does not merge the halves back into one 20-bit ripple, which missed timing in some builds.
  for (genvar k = 0; k < Adders; k++) begin : g_add
    (* keep *) logic [LowW:0] low_sum;
    (* keep *) logic [HighW-1:0] high_sum;
    (* keep *) logic [HighW-1:0] high_sum_carry;

    assign low_sum = {1'b0, add_a[k][LowW-1:0]} + {1'b0, add_b[k][LowW-1:0]} + (LowW + 1)'(add_carry[k]);
    assign high_sum = add_a[k][WideW-1:LowW] + add_b[k][WideW-1:LowW];
    assign high_sum_carry = add_a[k][WideW-1:LowW] + add_b[k][WideW-1:LowW] + 1'b1;
    assign add_sum[k] = {low_sum[LowW] ? high_sum_carry : high_sum, low_sum[LowW-1:0]};
  end

  assign z_addend   = turn_up ? step_negated_q : step_angle_q;
  assign z_low_sum  = {1'b0, z_low_q} + {1'b0, z_addend[HalfW-1:0]};
  assign z_high_sum = z_high_q + z_addend[PhaseW-1:HalfW] + HalfW'(z_carry_q);

  always_ff @(posedge clk) begin
    if (start) begin
      x_q <= x_load;
      y_q <= y_load;
      z_low_q <= z_load[HalfW-1:0];
      z_high_q <= z_load[PhaseW-1:HalfW];
      z_carry_q <= 1'b0;
    end else if (run_q) begin
      x_q <= turn_up ? add_sum[AddXUp] : add_sum[AddXDown];
      y_q <= turn_up ? add_sum[AddYUp] : add_sum[AddYDown];
      z_low_q <= z_low_sum[HalfW-1:0];
      z_high_q <= z_high_sum;
      z_carry_q <= z_low_sum[HalfW];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= run_q && (iter_q == IterW'(CordicIters - 1));
    end
  end

  assign busy  = run_q;
  assign x_out = x_q;
  assign y_out = y_q;

endmodule
