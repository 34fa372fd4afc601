module enm_bf_line
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    enm_bf_ctrl_if.line ctrl,
    enm_bf_line_wr_if.sink line_wr,
    enm_bf_line_rd_if.line line_rd
);

  localparam int unsigned BankW = $clog2(LineBanks);
  localparam int unsigned WordIndexW = FrameIndexW - BankW;
  localparam int unsigned RamRdLatency = 2;

  // newest frame and fill
  logic [FrameIndexW-1:0] frame_index_q;
  logic [FillW-1:0] fill_q;
  logic frame_done;

  assign frame_done = line_wr.valid && line_wr.last;

  // the first frame written after reset has index 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_index_q <= '1;
    end else if (frame_done) begin
      frame_index_q <= frame_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (ctrl.enable_rise) begin
      fill_q <= '0;
    end else if (frame_done && (fill_q != FillW'(FillMax))) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // the fill reads zero from the cycle of the rise, as the pass schedule states
  assign line_rd.frame_index = frame_index_q;
  assign line_rd.fill = ctrl.enable_rise ? '0 : fill_q;

  // write address
  logic [FrameIndexW-1:0] write_index;
  logic [BankW-1:0] write_bank;
  logic [LineAddrW-1:0] write_addr;

  assign write_index = frame_index_q + 1'b1;
  assign write_bank  = write_index[BankW-1:0];
  assign write_addr  = {line_wr.channel, write_index[FrameIndexW-1:BankW]};

  // read address per bank: bank b holds lane (index - b) mod 4
  logic [LineBanks-1:0][BankW-1:0] bank_lane;
  logic [LineBanks-1:0][WordIndexW-1:0] bank_word;
  logic [LineBanks-1:0] bank_read;
  logic [LineBanks-1:0] bank_write;

  for (genvar b = 0; b < LineBanks; b++) begin : g_bank_addr
    logic borrow;

    // the lane wraps past the index exactly when bank b lies one word back
    assign bank_lane[b] = line_rd.index[BankW-1:0] - BankW'(b);
    assign borrow = bank_lane[b] > line_rd.index[BankW-1:0];
    assign bank_word[b] = line_rd.index[FrameIndexW-1:BankW] - WordIndexW'(borrow);
    assign bank_read[b] = line_rd.req && line_rd.lane_en[bank_lane[b]];
    assign bank_write[b] = line_wr.valid && (write_bank == BankW'(b));
  end

  // banks
  logic [LineBanks-1:0][SampleW-1:0] bank_rdata;

  for (genvar b = 0; b < LineBanks; b++) begin : g_bank
    logic [LineAddrW-1:0] addr;

    // writes take the port, because the schedule keeps them apart from reads
    assign addr = bank_write[b] ? write_addr : {line_rd.channel, bank_word[b]};

    enm_ram_sp #(
        .Words(LineBankWords),
        .Width(SampleW),
        .AddrW(LineAddrW)
    ) u_bank (
        .clk(clk),
        .en(bank_read[b] || bank_write[b]),
        .we(bank_write[b]),
        .addr(addr),
        .wdata(line_wr.sample),
        .rdata(bank_rdata[b])
    );
  end

  // lane rotation after the ram output register
  logic [RamRdLatency-1:0][Lanes-1:0] lane_en_q;
  logic [RamRdLatency-1:0][BankW-1:0] rotation_q;
  logic [Lanes-1:0][SampleW-1:0] data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_en_q  <= '0;
      rotation_q <= '0;
    end else begin
      lane_en_q[0]  <= line_rd.req ? line_rd.lane_en : '0;
      rotation_q[0] <= line_rd.index[BankW-1:0];
      for (int i = 1; i < RamRdLatency; i++) begin
        lane_en_q[i]  <= lane_en_q[i-1];
        rotation_q[i] <= rotation_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_q <= '0;
    end else begin
      for (int k = 0; k < Lanes; k++) begin
        if (lane_en_q[RamRdLatency-1][k]) begin
          data_q[k] <= bank_rdata[rotation_q[RamRdLatency-1]-BankW'(k)];
        end else begin
          data_q[k] <= '0;
        end
      end
    end
  end

  assign line_rd.data = data_q;

endmodule
