module enm_fe_sync_hist
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // class bounds and span of the last completion
    input logic [NumClasses-1:0] class_used,
    input logic [NumClasses-1:0][BoundW-1:0] class_low,
    input logic [NumClasses-1:0][BoundW-1:0] class_high,
    input logic [BoundW-1:0] age_span,

    // pairing of a new cluster, stored when it pairs with no entry
    input logic pair_start,
    input entry_t new_entry,
    output logic pair_done,
    output logic pair_found,
    output logic [ClassW-1:0] pair_class,
    output entry_t pair_entry,

    // ageing after each sample
    input logic age_start,
    input logic [TimeW-1:0] age_base,
    output logic age_done,

    output logic ev_unpaired,
    output logic [HistCountW-1:0] count
);

  localparam int unsigned IndexW = $clog2(HistDepth);

  typedef enum logic [2:0] {
    HistIdle     = 3'd0,
    HistDistance = 3'd1,
    HistFit      = 3'd2,
    HistStore    = 3'd3,
    HistAgeDiff  = 3'd4,
    HistAgeCheck = 3'd5
  } hist_state_e;

  hist_state_e state;
  entry_t entries[HistDepth];
  logic [IndexW-1:0] index;
  logic [TimeW-1:0] distance;

  logic full;
  logic last_index;
  logic distance_small;
  logic [BoundW-1:0] distance_low;
  logic [NumClasses-1:0] fits;
  logic [ClassW-1:0] first_fit;
  logic aged;
  logic shift_out;

  assign full = count == HistCountW'(HistDepth);
  assign last_index = {1'b0, index} == count - 1'b1;

  // d = t_new - t_e read as signed, a class fits when D - tau <= d <= D + tau
  assign distance_small = !distance[TimeW-1] && (distance[TimeW-2:BoundW] == '0);
  assign distance_low = distance[BoundW-1:0];

  for (genvar c = 0; c < NumClasses; c++) begin : g_fit
    assign fits[c] = class_used[c] && distance_small &&
        (distance_low >= class_low[c]) && (distance_low <= class_high[c]);
  end

  always_comb begin
    first_fit = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (fits[c]) begin
        first_fit = ClassW'(c);
      end
    end
  end

  // b - t_oldest > S, read as signed
  assign aged = (count != '0) && !distance[TimeW-1] &&
      ((distance[TimeW-2:BoundW] != '0) || (distance_low > age_span));

  assign shift_out = ((state == HistStore) && full) || ((state == HistAgeCheck) && aged);

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      state <= HistIdle;
    end else begin
      unique case (state)
        HistIdle: begin
          if (pair_start) begin
            state <= (count == '0) ? HistStore : HistDistance;
          end else if (age_start) begin
            state <= HistAgeDiff;
          end
        end
        HistDistance: state <= HistFit;
        HistFit: begin
          if (|fits) begin
            state <= HistIdle;
          end else if (last_index) begin
            state <= HistStore;
          end else begin
            state <= HistDistance;
          end
        end
        HistStore: state <= HistIdle;
        HistAgeDiff: state <= HistAgeCheck;
        HistAgeCheck: state <= HistIdle;
        default: state <= HistIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state == HistIdle) && pair_start) begin
      index <= '0;
    end else if ((state == HistFit) && !(|fits)) begin
      index <= index + 1'b1;
    end
  end

  // The entry's count and the choice of the later time are registered in the state before the
  // difference, so the subtraction starts from registers. The difference is registered in
  // halves, the upper one for both borrows, and the lower one's borrow picks the upper half in
  // the compare cycle. A carry between the halves in one cycle would be joined into a 32-bit
  // ripple by synthesis.
  localparam int unsigned HalfW = TimeW / 2;

  logic [TimeW-1:0] minuend;
  logic [TimeW-1:0] subtrahend;
  logic age_select;
  logic [HalfW:0] diff_low;
  logic [HalfW-1:0] diff_high;
  logic [HalfW-1:0] diff_high_borrow;

  always_ff @(posedge clk) begin
    if (state == HistIdle) begin
      subtrahend <= entries[0].count;
    end else if (state == HistFit) begin
      subtrahend <= entries[index+1'b1].count;
    end
  end

  always_ff @(posedge clk) begin
    age_select <= (state == HistIdle) && !pair_start;
  end

  assign minuend = age_select ? age_base : new_entry.count;

  always_ff @(posedge clk) begin
    if ((state == HistDistance) || (state == HistAgeDiff)) begin
      diff_low <= {1'b0, minuend[HalfW-1:0]} - {1'b0, subtrahend[HalfW-1:0]};
      diff_high <= minuend[TimeW-1:HalfW] - subtrahend[TimeW-1:HalfW];
      diff_high_borrow <= minuend[TimeW-1:HalfW] - subtrahend[TimeW-1:HalfW] - 1'b1;
    end
  end

  assign distance = {diff_low[HalfW] ? diff_high_borrow : diff_high, diff_low[HalfW-1:0]};

  always_ff @(posedge clk) begin
    if ((state == HistFit) && (|fits)) begin
      pair_entry <= entries[index];
      pair_class <= first_fit;
    end
  end

  // entries, oldest first
  always_ff @(posedge clk) begin
    if (shift_out) begin
      for (int e = 0; e < HistDepth - 1; e++) begin
        entries[e] <= entries[e+1];
      end
    end
    if (state == HistStore) begin
      if (full) begin
        entries[HistDepth-1] <= new_entry;
      end else begin
        entries[count[IndexW-1:0]] <= new_entry;
      end
    end
  end

  // the paired entry and every later one leave without counting
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      count <= '0;
    end else if ((state == HistFit) && (|fits)) begin
      count <= {1'b0, index};
    end else if ((state == HistStore) && !full) begin
      count <= count + 1'b1;
    end else if ((state == HistAgeCheck) && aged) begin
      count <= count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      pair_done   <= 1'b0;
      pair_found  <= 1'b0;
      age_done    <= 1'b0;
      ev_unpaired <= 1'b0;
    end else begin
      pair_done   <= ((state == HistFit) && (|fits)) || (state == HistStore);
      pair_found  <= (state == HistFit) && (|fits);
      age_done    <= state == HistAgeCheck;
      ev_unpaired <= shift_out;
    end
  end

endmodule
