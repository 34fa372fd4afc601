module enm_fe_sync_queue
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic push,
    input record_t push_record,
    enm_fe_rec_if.source rec,
    output logic [1:0] depth,
    output logic ev_sync,
    output logic ev_busy,
    output logic ev_cut
);

  record_t slots[QueueDepth];
  logic pop;
  logic flush;
  logic leave;
  logic accept;
  logic [1:0] tail;

  assign rec.valid = enable && (depth != '0);
  assign rec.rec = slots[0];

  assign pop = rec.valid && rec.ready;
  assign flush = !enable && (depth != '0);
  assign leave = pop || flush;

  // a record popped in the same cycle makes room for the push
  assign accept = push && ((depth != 2'(QueueDepth)) || pop);
  assign tail = leave ? depth - 1'b1 : depth;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      depth <= '0;
    end else begin
      depth <= tail + {1'b0, accept};
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      slots[0] <= slots[1];
    end
    if (accept) begin
      slots[tail[0]] <= push_record;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_sync <= 1'b0;
      ev_busy <= 1'b0;
      ev_cut  <= 1'b0;
    end else begin
      ev_sync <= accept;
      ev_busy <= push && !accept;
      ev_cut  <= flush;
    end
  end

endmodule
