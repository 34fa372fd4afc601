// frame writes from the receiver into the delay line, channel 0 first
interface enm_bf_line_wr_if;
  import enm_bf_pkg::*;

  logic valid;
  logic [ChannelW-1:0] channel;
  logic [SampleW-1:0] sample;
  logic last;

  modport source(output valid, output channel, output sample, output last);

  modport sink(input valid, input channel, input sample, input last);

  modport monitor(input valid, input channel, input sample, input last);

endinterface
