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

  // operands as given, their signs and the sign of the product
  logic a_negative;
  logic b_negative;
  logic [MulAW-1:0] a_q;
  logic [MulBW-1:0] b_q;
  logic a_negative_q;
  logic b_negative_q;
  logic negate_q;
  logic [1:0] a_last_q;
  logic b_last_q;

  // chunk pair issue
  logic issue_run;
  logic [1:0] a_index;
  logic b_index;
  logic issue_last;
  logic [ChunkW-1:0] a_raw;
  logic [ChunkW-1:0] b_raw;
  logic a_carry;
  logic b_carry;
  logic [ChunkW-1:0] a_chunk;
  logic [ChunkW-1:0] b_chunk;

  // pipeline: operands, four 8 x 8 quarters, partial product, placed, accumulate, sign
  localparam int unsigned ByteW = ChunkW / 2;

  logic [ChunkW-1:0] op_a_q;
  logic [ChunkW-1:0] op_b_q;
  logic op_valid_q;
  logic op_last_q;
  logic [1:0] op_shift_q;

  logic [2*ByteW-1:0] quarter_hh_q;
  logic [2*ByteW-1:0] quarter_hl_q;
  logic [2*ByteW-1:0] quarter_lh_q;
  logic [2*ByteW-1:0] quarter_ll_q;
  logic quarter_valid_q;
  logic quarter_last_q;
  logic [1:0] quarter_shift_q;

  logic [PartialW-1:0] partial_q;
  logic partial_valid_q;
  logic partial_last_q;
  logic [1:0] partial_shift_q;

  logic [MulProdW-1:0] placed_q;
  logic placed_valid_q;
  logic placed_last_q;

  logic [1:0] settle_q;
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
      a_negative_q <= a_negative;
      b_negative_q <= b_negative;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      a_q      <= a;
      b_q      <= b;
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

  // A chunk of the magnitude of a negative operand is its inverted chunk plus the carry of
  // -x = ~x + 1, which reaches it when every lower chunk is zero. The magnitude is formed chunk
  // by chunk as it is issued, so the start cycle only registers the operands.
  always_comb begin
    unique case (a_index)
      2'd0: begin
        a_raw   = a_q[ChunkW-1:0];
        a_carry = 1'b1;
      end
      2'd1: begin
        a_raw   = a_q[2*ChunkW-1:ChunkW];
        a_carry = a_q[ChunkW-1:0] == '0;
      end
      default: begin
        a_raw   = a_q[3*ChunkW-1:2*ChunkW];
        a_carry = a_q[2*ChunkW-1:0] == '0;
      end
    endcase
  end

  assign b_raw   = b_index ? b_q[2*ChunkW-1:ChunkW] : b_q[ChunkW-1:0];
  assign b_carry = !b_index || (b_q[ChunkW-1:0] == '0);
  assign a_chunk = a_negative_q ? ~a_raw + ChunkW'(a_carry) : a_raw;
  assign b_chunk = b_negative_q ? ~b_raw + ChunkW'(b_carry) : b_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid_q      <= 1'b0;
      quarter_valid_q <= 1'b0;
      partial_valid_q <= 1'b0;
      placed_valid_q  <= 1'b0;
      settle_q        <= '0;
      finish_q        <= 1'b0;
      done            <= 1'b0;
    end else begin
      op_valid_q      <= issue_run;
      quarter_valid_q <= op_valid_q;
      partial_valid_q <= quarter_valid_q;
      placed_valid_q  <= partial_valid_q;
      settle_q        <= {settle_q[0], placed_valid_q && placed_last_q};
      finish_q        <= settle_q[1];
      done            <= finish_q;
    end
  end

  // the outer quarters sit side by side and the inner two are added to them
  logic [PartialW-1:0] partial_sum;

  assign partial_sum = {quarter_hh_q, quarter_ll_q} + (PartialW'(quarter_hl_q) << ByteW) +
      (PartialW'(quarter_lh_q) << ByteW);

  always_ff @(posedge clk) begin
    op_a_q <= a_chunk;
    op_b_q <= b_chunk;
    op_last_q <= issue_last;
    op_shift_q <= a_index + {1'b0, b_index};
    quarter_hh_q <= op_a_q[ChunkW-1:ByteW] * op_b_q[ChunkW-1:ByteW];
    quarter_hl_q <= op_a_q[ChunkW-1:ByteW] * op_b_q[ByteW-1:0];
    quarter_lh_q <= op_a_q[ByteW-1:0] * op_b_q[ChunkW-1:ByteW];
    quarter_ll_q <= op_a_q[ByteW-1:0] * op_b_q[ByteW-1:0];
    quarter_last_q <= op_last_q;
    quarter_shift_q <= op_shift_q;
    partial_q <= partial_sum;
    partial_last_q <= quarter_last_q;
    partial_shift_q <= quarter_shift_q;
    placed_q <= {(MulProdW - PartialW)'(0), partial_q} << (ChunkW * partial_shift_q);
    placed_last_q <= partial_last_q;
  end

  // Accumulate modulo 2^60 in three 20-bit segments, each taking the carry of the one below a
  // cycle late, so the sum settles two cycles after the last partial product. A negative
  // product starts the sum at -1 and is inverted at the end, since -s = ~(s - 1), which leaves
  // no adder behind the sum.
  localparam int unsigned SegmentW = 20;
  localparam int unsigned Segments = MulProdW / SegmentW;

  logic start_negative;
  logic [MulProdW-1:0] sum;
  logic [Segments-2:0] carry_q;

  assign start_negative = a_negative != b_negative;

  for (genvar k = 0; k < Segments; k++) begin : g_segment
    logic [SegmentW-1:0] part_q;
    logic [SegmentW-1:0] part_add;
    logic [SegmentW:0] part_sum;
    logic carry_in;

    if (k == 0) begin : g_first
      assign carry_in = 1'b0;
    end else begin : g_next
      assign carry_in = carry_q[k-1];
    end

    assign part_add = placed_valid_q ? placed_q[k*SegmentW+:SegmentW] : '0;
    assign part_sum = {1'b0, part_q} + {1'b0, part_add} + (SegmentW + 1)'(carry_in);

    always_ff @(posedge clk) begin
      if (start) begin
        part_q <= {SegmentW{start_negative}};
      end else begin
        part_q <= part_sum[SegmentW-1:0];
      end
    end

    if (k < Segments - 1) begin : g_carry
      always_ff @(posedge clk) begin
        if (start) begin
          carry_q[k] <= 1'b0;
        end else begin
          carry_q[k] <= part_sum[SegmentW];
        end
      end
    end else begin : g_top
      // the carry out of the top segment leaves the 60 bits
      logic unused_carry;

      assign unused_carry = part_sum[SegmentW];
    end

    assign sum[k*SegmentW+:SegmentW] = part_q;
  end

  always_ff @(posedge clk) begin
    if (finish_q) begin
      product <= negate_q ? ~sum : sum;
    end
  end

endmodule
