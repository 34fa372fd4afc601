// interpolator stand-in for the ring proof: busy, done and result are free in every cycle
module enm_fe_resamp_farrow
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic [FracW-1:0] mu,
    input logic [enm_fe_tables_pkg::FarrowTaps-1:0][SampleW-1:0] window,
    output logic running,
    output logic done,
    output logic [SampleW-1:0] result
);

  logic unused;

  assign unused = clk ^ rst_n ^ flush ^ start ^ (^mu) ^ (^window);

  assign running = enm_fe_ring_formal.farrow_running;
  assign done = enm_fe_ring_formal.farrow_done;
  assign result = enm_fe_ring_formal.farrow_result;

endmodule
