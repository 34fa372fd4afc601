package enm_fe_sync_pkg;
  import enm_fe_pkg::*;

  // candidate store: the first arrivals, then the strongest
  localparam int unsigned NumCands = FirstArrivals + 1;
  localparam int unsigned StrongSlot = FirstArrivals;
  localparam int unsigned CandCountW = $clog2(FirstArrivals + 1);
  localparam int unsigned CandIndexW = $clog2(NumCands);

  // samples t - 1, t, t + 1 around an arrival
  localparam int unsigned Neighbours = 3;

  // class bounds and ageing span, D + tau below 2^14 for any 13-bit D
  localparam int unsigned BoundW = SpacingW + 1;

  // serial multiplier: 16-bit chunks, three of a, two of b, product modulo 2^60
  localparam int unsigned ChunkW = 16;
  localparam int unsigned MulAW = 3 * ChunkW;
  localparam int unsigned MulBW = 2 * ChunkW;
  localparam int unsigned MulProdW = 60;

  typedef struct packed {
    logic [TimeW-1:0] count;
    logic [MetricW-1:0] metric;
    logic [EnergyW-1:0] energy;
    logic [Neighbours-1:0][CorrW-1:0] corr_i;
    logic [Neighbours-1:0][CorrW-1:0] corr_q;
  } cand_t;

  typedef struct packed {
    logic [TimeW-1:0] count;
    logic [Neighbours-1:0][MagW-1:0] mag;
    logic [MetricW-1:0] metric;
    logic [EnergyW-1:0] energy;
  } entry_t;

  typedef enum logic [1:0] {
    OpSpan   = 2'd0,
    OpEntry  = 2'd1,
    OpRecord = 2'd2
  } calc_op_e;

endpackage
