module enm_fe_corr_acc #(
    parameter int unsigned Width = 36,
    parameter int unsigned SegmentW = 18
) (
    input logic clk,
    input logic clear,
    input logic [Width-1:0] add_a,
    input logic [Width-1:0] add_b,
    output logic [Width-1:0] sum
);

  localparam int unsigned Segments = (Width + SegmentW - 1) / SegmentW;
  localparam int unsigned TopW = Width - (Segments - 1) * SegmentW;
  localparam int unsigned PartW = SegmentW + 2;

  if (Segments < 2) begin : g_shape_check
    $error("accumulator of %0d bits needs no segments", Width);
  end

  logic [Segments-2:0][1:0] carry_q;

  // A segment adds its slices of both inputs and the carry that the segment below
  // registered a cycle earlier, so the sum settles Segments - 1 cycles after the last add.
  for (genvar k = 0; k < Segments - 1; k++) begin : g_segment
    logic [SegmentW-1:0] part_q;
    logic [PartW-1:0] carry_in;
    logic [PartW-1:0] part_sum;

    if (k == 0) begin : g_first
      assign carry_in = '0;
    end else begin : g_next
      assign carry_in = PartW'(carry_q[k-1]);
    end

    assign part_sum = PartW'(part_q) + PartW'(add_a[k*SegmentW+:SegmentW]) +
        PartW'(add_b[k*SegmentW+:SegmentW]) + carry_in;

    always_ff @(posedge clk) begin
      if (clear) begin
        part_q <= '0;
        carry_q[k] <= '0;
      end else begin
        part_q <= part_sum[SegmentW-1:0];
        carry_q[k] <= part_sum[PartW-1:SegmentW];
      end
    end

    assign sum[k*SegmentW+:SegmentW] = part_q;
  end

  // top segment, its carry out is dropped because the sum never leaves the width
  logic [TopW-1:0] top_q;

  always_ff @(posedge clk) begin
    if (clear) begin
      top_q <= '0;
    end else begin
      top_q <= top_q + add_a[Width-1-:TopW] + add_b[Width-1-:TopW] + TopW'(carry_q[Segments-2]);
    end
  end

  assign sum[Width-1-:TopW] = top_q;

endmodule
