package enm_sbm_pkg;
  import enm_pkg::*;

  // table operations, in issue priority order
  typedef enum logic [1:0] {
    OpRelease = 2'd0,
    OpBurst   = 2'd1,
    OpTimeout = 2'd2,
    OpFlush   = 2'd3
  } sbm_op_e;

  // pool change requested by the decision stage
  typedef struct packed {
    logic alloc;
    logic free;
    logic lock;
    logic unlock;
    logic restart;
    logic [BufW-1:0] buf_id;
    logic [PidW-1:0] pid;
  } pool_cmd_t;

endpackage
