module enm_fe_sync_mul
  import enm_fe_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [MulAW-1:0] a,
    input logic a_signed,
    input logic [1:0] a_chunks,
    input logic [MulBW-1:0] b,
    input logic b_signed,
    input logic b_wide,
    output logic done,
    output logic [MulProdW-1:0] product
);

  localparam int unsigned PartialW = 2 * ChunkW;

  // magnitudes of the operands and the sign of the product
  logic a_negative;
  logic b_negative;
  logic [MulAW-1:0] a_q;
  logic [MulBW-1:0] b_q;
  logic negate_q;
  logic [1:0] a_last_q;
  logic b_last_q;

  // chunk pair issue
  logic issue_run;
  logic [1:0] a_index;
  logic b_index;
  logic issue_last;
  logic [ChunkW-1:0] a_chunk;
  logic [ChunkW-1:0] b_chunk;

  // pipeline: operands, two half products, partial product, placed, accumulate, sign
  localparam int unsigned HalfW = ChunkW / 2;
  localparam int unsigned HalfProdW = ChunkW + HalfW;

  logic [ChunkW-1:0] op_a_q;
  logic [ChunkW-1:0] op_b_q;
  logic op_valid_q;
  logic op_last_q;
  logic [1:0] op_shift_q;

  logic [HalfProdW-1:0] half_lo_q;
  logic [HalfProdW-1:0] half_hi_q;
  logic half_valid_q;
  logic half_last_q;
  logic [1:0] half_shift_q;

  logic [PartialW-1:0] partial_q;
  logic partial_valid_q;
  logic partial_last_q;
  logic [1:0] partial_shift_q;

  logic [MulProdW-1:0] placed_q;
  logic placed_valid_q;
  logic placed_last_q;

  logic [MulProdW-1:0] sum_q;
  logic finish_q;

  assign a_negative = a_signed && a[MulAW-1];
  assign b_negative = b_signed && b[MulBW-1];
  assign issue_last = (a_index == a_last_q) && (b_index == b_last_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_run <= 1'b0;
    end else if (start) begin
      issue_run <= 1'b1;
    end else if (issue_run && issue_last) begin
      issue_run <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      a_q      <= a_negative ? -a : a;
      b_q      <= b_negative ? -b : b;
      negate_q <= a_negative != b_negative;
      a_last_q <= a_chunks - 1'b1;
      b_last_q <= b_wide;
      a_index  <= '0;
      b_index  <= 1'b0;
    end else if (issue_run) begin
      if (b_index == b_last_q) begin
        b_index <= 1'b0;
        a_index <= a_index + 1'b1;
      end else begin
        b_index <= 1'b1;
      end
    end
  end

  always_comb begin
    unique case (a_index)
      2'd0: a_chunk = a_q[ChunkW-1:0];
      2'd1: a_chunk = a_q[2*ChunkW-1:ChunkW];
      default: a_chunk = a_q[3*ChunkW-1:2*ChunkW];
    endcase
  end

  assign b_chunk = b_index ? b_q[2*ChunkW-1:ChunkW] : b_q[ChunkW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid_q      <= 1'b0;
      half_valid_q    <= 1'b0;
      partial_valid_q <= 1'b0;
      placed_valid_q  <= 1'b0;
      finish_q        <= 1'b0;
      done            <= 1'b0;
    end else begin
      op_valid_q      <= issue_run;
      half_valid_q    <= op_valid_q;
      partial_valid_q <= half_valid_q;
      placed_valid_q  <= partial_valid_q;
      finish_q        <= placed_valid_q && placed_last_q;
      done            <= finish_q;
    end
  end

  always_ff @(posedge clk) begin
    op_a_q          <= a_chunk;
    op_b_q          <= b_chunk;
    op_last_q       <= issue_last;
    op_shift_q      <= a_index + {1'b0, b_index};
    half_lo_q       <= op_a_q * op_b_q[HalfW-1:0];
    half_hi_q       <= op_a_q * op_b_q[ChunkW-1:HalfW];
    half_last_q     <= op_last_q;
    half_shift_q    <= op_shift_q;
    partial_q       <= (PartialW'(half_hi_q) << HalfW) + PartialW'(half_lo_q);
    partial_last_q  <= half_last_q;
    partial_shift_q <= half_shift_q;
    placed_q        <= {(MulProdW - PartialW)'(0), partial_q} << (ChunkW * partial_shift_q);
    placed_last_q   <= partial_last_q;
  end

  // accumulate modulo 2^60, then apply the sign
  always_ff @(posedge clk) begin
    if (start) begin
      sum_q <= '0;
    end else if (placed_valid_q) begin
      sum_q <= sum_q + placed_q;
    end
  end

  always_ff @(posedge clk) begin
    if (finish_q) begin
      product <= negate_q ? -sum_q : sum_q;
    end
  end

endmodule
