module enm_bf_meter
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_bf_ctrl_if.meter ctrl,
    enm_bf_line_wr_if.monitor line_wr,
    enm_bf_pass_if.meter pass,
    enm_bf_beam_if.monitor beam
);

  localparam int unsigned Meters = Channels + Beams;
  localparam int unsigned MeterIndexW = 5;
  localparam int unsigned AgeW = 10;
  localparam int unsigned WindowCountW = MeterKMax + 1;
  localparam int unsigned HeldW = MeterSumW - MeterKMin;
  localparam int unsigned HalfW = SampleW / 2;
  localparam int unsigned PartW = SampleW + HalfW + 1;

  // frame of the next pass, squared when it is taken
  logic [SampleW-1:0] pending_q[Channels];

  // cycles since the latest take
  logic [AgeW-1:0] age_q;
  logic commit;
  logic [ChannelW-1:0] commit_channel;

  // squarer
  logic square_in_valid_q;
  logic [MeterIndexW-1:0] square_in_index_q;
  logic signed [SampleW-1:0] square_in_q;
  logic part_valid_q;
  logic [MeterIndexW-1:0] part_index_q;
  logic signed [PartW-1:0] part_low_q;
  logic signed [PartW-1:0] part_high_q;
  logic signed [ProductW-1:0] product;
  logic square_valid_q;
  logic [MeterIndexW-1:0] square_index_q;
  logic [SquareW-1:0] square_q;

  // sums
  logic [MeterSumW-1:0] sum_q[Meters];
  logic [MeterSumW-1:0] sum_selected;
  logic [MeterSumW-1:0] sum_next;

  // window
  logic open_q;
  logic restart_q;
  logic last_q;
  logic [MeterKW-1:0] window_k_q;
  logic [WindowCountW-1:0] count_q;
  logic [WindowCountW-1:0] count_next;
  logic new_window;
  logic latch;

  // results, held with the low MeterKMin bits dropped and shifted by the rest on read
  logic [HeldW-1:0] held_q[Meters];
  logic [MeterKW-1:0] held_k_q;
  logic [MeterSeqW-1:0] seq_q;
  logic [HeldW-1:0] selected;
  logic [MeterKW-1:0] shift;

  // the frame's tlast, the clip flags and the product's sign carry nothing for the meter
  logic unused_inputs;

  assign unused_inputs = line_wr.last ^ beam.clip ^ product[ProductW-1];

  // pending frame
  always_ff @(posedge clk) begin
    if (line_wr.valid) begin
      pending_q[line_wr.channel] <= line_wr.sample;
    end
  end

  // pass age, stopped at the latch offset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (pass.take) begin
      age_q <= AgeW'(1);
    end else if ((age_q != '0) && (age_q != AgeW'(MeterLatchOffset))) begin
      age_q <= age_q + 1'b1;
    end else begin
      age_q <= '0;
    end
  end

  // Channel c of the taken frame enters the squarer in cycle P + 1 + c. The next frame is
  // written after the pass, and the pass's beams come from P + 74, so nothing else needs
  // the squarer then.
  assign commit = (age_q != '0) && (age_q <= AgeW'(Channels));
  assign commit_channel = ChannelW'(age_q - 1'b1);

  // squarer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_in_valid_q <= 1'b0;
    end else begin
      square_in_valid_q <= commit || beam.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      square_in_q <= pending_q[commit_channel];
      square_in_index_q <= MeterIndexW'(commit_channel);
    end else if (beam.valid) begin
      square_in_q <= beam.sample;
      square_in_index_q <= MeterIndexW'(Channels) + MeterIndexW'(beam.beam);
    end
  end

  // the square is formed from the products with the low and high halves of the sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid_q   <= 1'b0;
      square_valid_q <= 1'b0;
    end else begin
      part_valid_q   <= square_in_valid_q;
      square_valid_q <= part_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    part_index_q <= square_in_index_q;
    part_low_q   <= square_in_q * $signed({1'b0, square_in_q[HalfW-1:0]});
    part_high_q  <= square_in_q * $signed(square_in_q[SampleW-1:HalfW]);
  end

  assign product = (ProductW'(part_high_q) <<< HalfW) + ProductW'(part_low_q);

  // a square is at most 2^30, so the sign bit of the product is always zero
  always_ff @(posedge clk) begin
    square_index_q <= part_index_q;
    square_q <= product[SquareW-1:0];
  end

  // window
  assign new_window = pass.take && (!open_q || restart_q);
  assign latch = last_q && (age_q == AgeW'(MeterLatchOffset));
  assign count_next = new_window ? WindowCountW'(1) : count_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= ctrl.ev_commit_done || ctrl.enable_rise || (restart_q && !pass.take);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      last_q <= 1'b0;
      window_k_q <= MeterKReset;
      count_q <= '0;
    end else if (pass.take) begin
      open_q  <= 1'b1;
      count_q <= count_next;
      if (new_window) begin
        window_k_q <= ctrl.meter_k;
        last_q <= count_next == (WindowCountW'(1) << ctrl.meter_k);
      end else begin
        last_q <= count_next == (WindowCountW'(1) << window_k_q);
      end
    end else if (latch) begin
      open_q <= 1'b0;
      last_q <= 1'b0;
    end
  end

  // one adder for every sum, the index decoded so no read passes the last sum
  always_comb begin
    sum_selected = '0;
    for (int i = 0; i < Meters; i++) begin
      if (square_index_q == MeterIndexW'(i)) begin
        sum_selected = sum_q[i];
      end
    end
  end

  assign sum_next = sum_selected + MeterSumW'(square_q);

  // sums, cleared at the first take of a window
  always_ff @(posedge clk) begin
    if (!rst_n || new_window) begin
      for (int i = 0; i < Meters; i++) begin
        sum_q[i] <= '0;
      end
    end else if (square_valid_q) begin
      for (int i = 0; i < Meters; i++) begin
        if (square_index_q == MeterIndexW'(i)) begin
          sum_q[i] <= sum_next;
        end
      end
    end
  end

  // latch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Meters; i++) begin
        held_q[i] <= '0;
      end
      held_k_q <= MeterKW'(MeterKMin);
      seq_q <= '0;
    end else if (latch) begin
      for (int i = 0; i < Meters; i++) begin
        held_q[i] <= sum_q[i][MeterSumW-1:MeterKMin];
      end
      held_k_q <= window_k_q;
      seq_q <= seq_q + 1'b1;
    end
  end

  assign ctrl.ev_meter_ready = latch;
  assign ctrl.meter_seq = seq_q;

  // read
  assign selected = (ctrl.meter_sel < MeterIndexW'(Meters)) ? held_q[ctrl.meter_sel] : '0;
  assign shift = held_k_q - MeterKW'(MeterKMin);
  assign ctrl.meter_value = MeterResultW'(selected >> shift);

endmodule
