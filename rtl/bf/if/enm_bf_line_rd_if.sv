// engine reads of four consecutive samples of one channel, lane k holding sample index - k
interface enm_bf_line_rd_if;
  import enm_bf_pkg::*;

  logic req;
  logic [ChannelW-1:0] channel;
  logic [FrameIndexW-1:0] index;
  logic [Lanes-1:0] lane_en;

  // LineRdLatency cycles after req, zero in lanes not enabled
  logic [Lanes-1:0][SampleW-1:0] data;

  // newest frame written and frames written since enable was set
  logic [FrameIndexW-1:0] frame_index;
  logic [FillW-1:0] fill;

  modport engine(
      output req,
      output channel,
      output index,
      output lane_en,
      input data,
      input frame_index,
      input fill
  );

  modport line(
      input req,
      input channel,
      input index,
      input lane_en,
      output data,
      output frame_index,
      output fill
  );

  modport monitor(
      input req,
      input channel,
      input index,
      input lane_en,
      input data,
      input frame_index,
      input fill
  );

endinterface
