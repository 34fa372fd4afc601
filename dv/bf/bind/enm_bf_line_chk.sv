module enm_bf_line_chk
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable_rise,
    input logic wr_valid,
    input logic [ChannelW-1:0] wr_channel,
    input logic [SampleW-1:0] wr_sample,
    input logic wr_last,
    input logic rd_req,
    input logic [ChannelW-1:0] rd_channel,
    input logic [FrameIndexW-1:0] rd_index,
    input logic [Lanes-1:0] rd_lane_en,
    input logic [Lanes-1:0][SampleW-1:0] rd_data,
    input logic [FrameIndexW-1:0] frame_index,
    input logic [FillW-1:0] fill,
    input logic [LineBanks-1:0] bank_read,
    input logic [LineBanks-1:0] bank_write
);

  logic frame_done;

  assign frame_done = wr_valid && wr_last;

  // one access per bank and cycle
  a_bank_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_write) == '0);

  a_one_bank_written :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_write));

  a_read_banks :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      bank_read
  ) == (rd_req ? $countones(
      rd_lane_en
  ) : 0));

  // frame index and fill
  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |=> frame_index == $past(
      frame_index
  ) + 1'b1);

  a_index_held :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_done |=> frame_index == $past(
      frame_index
  ));

  a_fill_max :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= FillW'(FillMax));

  a_fill_rise :
  assert property (@(posedge clk) disable iff (!rst_n) enable_rise |-> fill == '0);

  a_fill_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done && !enable_rise |=> enable_rise ||
      fill == (($past(
      fill
  ) == FillW'(FillMax)) ? $past(
      fill
  ) : $past(
      fill
  ) + 1'b1));

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_done |=> enable_rise || fill == $past(
      fill
  ));

  // reads: a shadow of every sample written since reset
  logic [SampleW-1:0] shadow[Channels][LineDepth];
  logic [Channels-1:0][LineDepth-1:0] written;
  logic [FrameIndexW-1:0] write_index;

  assign write_index = frame_index + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (wr_valid) begin
      written[wr_channel][write_index] <= 1'b1;
      shadow[wr_channel][write_index]  <= wr_sample;
    end
  end

  logic [LineRdLatency-1:0][Lanes-1:0] lane_req;
  logic [LineRdLatency-1:0][Lanes-1:0] lane_known;
  logic [LineRdLatency-1:0][Lanes-1:0][SampleW-1:0] lane_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_req   <= '0;
      lane_known <= '0;
    end else begin
      for (int k = 0; k < Lanes; k++) begin
        logic [FrameIndexW-1:0] index;
        index = rd_index - FrameIndexW'(k);
        lane_req[0][k] <= rd_req && rd_lane_en[k];
        lane_known[0][k] <= rd_req && rd_lane_en[k] && written[rd_channel][index];
        lane_expected[0][k] <= shadow[rd_channel][index];
      end
      for (int i = 1; i < LineRdLatency; i++) begin
        lane_req[i] <= lane_req[i-1];
        lane_known[i] <= lane_known[i-1];
        lane_expected[i] <= lane_expected[i-1];
      end
    end
  end

  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    a_lane_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !lane_req[LineRdLatency-1][k] |-> rd_data[k] == '0);

    a_lane_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_known[LineRdLatency-1][k] |-> rd_data[k] == lane_expected[LineRdLatency-1][k]);
  end

endmodule

bind enm_bf_line enm_bf_line_chk u_line_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable_rise(ctrl.enable_rise),
    .wr_valid(line_wr.valid),
    .wr_channel(line_wr.channel),
    .wr_sample(line_wr.sample),
    .wr_last(line_wr.last),
    .rd_req(line_rd.req),
    .rd_channel(line_rd.channel),
    .rd_index(line_rd.index),
    .rd_lane_en(line_rd.lane_en),
    .rd_data(line_rd.data),
    .frame_index(line_rd.frame_index),
    .fill(line_rd.fill),
    .bank_read(bank_read),
    .bank_write(bank_write)
);
