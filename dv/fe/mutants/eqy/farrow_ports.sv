module farrow_ports
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush_request,
    input logic start,
    input logic [FracW-1:0] mu,
    input logic [enm_fe_tables_pkg::FarrowTaps-1:0][SampleW-1:0] window,
    output logic running,
    output logic done,
    output logic [SampleW-1:0] result
);

  // The resampler drives flush from its state: a cut or a finished burst holds it for three
  // cycles or more (cut or drain, idle, check), and after reset the state is idle, so it is
  // high for the two cycles after the last reset edge. Every flush here has that shape.
  logic flush_q;
  logic reset_q;
  logic reset_qq;
  logic flush;

  always_ff @(posedge clk) begin
    flush_q  <= flush_request;
    reset_q  <= !rst_n;
    reset_qq <= reset_q;
  end

  assign flush = flush_request || flush_q || reset_q || reset_qq;

  enm_fe_resamp_farrow u_farrow (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .mu(mu),
      .window(window),
      .running(running),
      .done(done),
      .result(result)
  );

endmodule
