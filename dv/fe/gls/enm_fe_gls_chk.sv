// control outputs of the netlist, which starts from x in every register
module enm_fe_gls_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       s_adc_tready,
    input logic       m_bb_tvalid,
    input logic [1:0] m_bb_tuser,
    input logic       m_bb_tlast,
    input logic       pready,
    input logic       pslverr,
    input logic       irq
);

  logic [4:0] control;
  logic [2:0] beat_flags;
  longint unsigned cycles;
  longint unsigned known_cycles;
  longint unsigned beats;
  longint unsigned known_beats;

  assign control = {m_bb_tvalid, s_adc_tready, pready, pslverr, irq};
  assign beat_flags = {m_bb_tuser, m_bb_tlast};

  // pready and pslverr are checked outside an access too, so that an x reaches no bus
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(control))
  else $error("unknown control output after reset: %b", control);

  assert property (@(posedge clk) disable iff (!rst_n) m_bb_tvalid === 1'b1 |-> !$isunknown(
      beat_flags
  ))
  else $error("unknown m_bb_tuser or m_bb_tlast on a valid beat: %b", beat_flags);

  // counts restart at every reset, so they cover the last one
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      cycles <= 0;
      known_cycles <= 0;
      beats <= 0;
      known_beats <= 0;
    end else begin
      cycles <= cycles + 1;
      if (!$isunknown(control)) known_cycles <= known_cycles + 1;
      if (m_bb_tvalid === 1'b1) begin
        beats <= beats + 1;
        if (!$isunknown(beat_flags)) known_beats <= known_beats + 1;
      end
    end
  end

  final begin
    $display("control outputs known in %0d of %0d cycles after reset", known_cycles, cycles);
    $display("m_bb_tuser and m_bb_tlast known in %0d of %0d valid cycles", known_beats, beats);
  end

endmodule

bind enm_fe_top enm_fe_gls_chk u_gls_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_adc_tready(s_adc_tready),
    .m_bb_tvalid(m_bb_tvalid),
    .m_bb_tuser(m_bb_tuser),
    .m_bb_tlast(m_bb_tlast),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq)
);
