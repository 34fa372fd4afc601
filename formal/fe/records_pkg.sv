package enm_fe_records_pkg;

  // calculator latency, op_start to op_done
  localparam int unsigned CalcSpanCycles = 97;
  localparam int unsigned CalcEntryMax = 301;
  localparam int unsigned CalcRecordMax = 165;

  // sequencer idle after a sample is taken, and metric.ready one cycle later
  localparam int unsigned SeqIdleBound = 594;
  localparam int unsigned ReadyBound = 595;

  // first header beat on m_bb after the resampler takes a record, and after a push into an
  // empty queue while the resampler is idle
  localparam int unsigned StartBound = 18;
  localparam int unsigned PushStartBound = 19;

endpackage
