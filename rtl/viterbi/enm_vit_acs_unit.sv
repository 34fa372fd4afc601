module enm_vit_acs_unit
  import enm_pkg::*;
(
    input  logic [PmW-1:0] pm_even,
    input  logic [PmW-1:0] pm_odd,
    input  logic [BmW-1:0] bm_even,
    input  logic [BmW-1:0] bm_odd,
    output logic [PmW-1:0] pm_new,
    output logic [PmW-1:0] pm_diff,
    output logic           dec
);

  logic [PmW-1:0] cand_even;
  logic [PmW-1:0] cand_odd;

  assign cand_even = pm_even + PmW'(bm_even);
  assign cand_odd  = pm_odd + PmW'(bm_odd);

  // modulo compare, a tie keeps the even predecessor
  assign pm_diff   = cand_odd - cand_even;
  assign dec       = pm_diff[PmW-1];
  assign pm_new    = dec ? cand_odd : cand_even;

endmodule
