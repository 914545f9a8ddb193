// Age matrix that picks the oldest of a set of queued entries.
module hs_tracker_age #(
    parameter int unsigned ENTRIES = 32
) (
    input  logic               i_clk,
    input  logic               i_rst_n,    // checks only
    input  logic [ENTRIES-1:0] i_enqueue,  // entries that join the queue this cycle
    input  logic [ENTRIES-1:0] i_queued,   // entries in the queue now
    output logic [ENTRIES-1:0] o_oldest
);

  // Row i, column j set means entry i was queued before entry j. The bits need
  // no reset because an entry rewrites its own row and column whenever it is
  // queued, and only pairs of queued entries are ever read.
  logic [ENTRIES-1:0][ENTRIES-1:0] older_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_nxt;

  // UPDATE
  // Entries queued in the same cycle are ordered by index.
  always_comb begin
    older_nxt = older_r;
    for (int row = 0; row < ENTRIES; row++) begin
      for (int column = 0; column < ENTRIES; column++) begin
        if (i_enqueue[row]) begin
          older_nxt[row][column] = i_enqueue[column] && (row < column);
        end else if (i_enqueue[column]) begin
          older_nxt[row][column] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    older_r <= older_nxt;
  end

  // OLDEST SELECT
  always_comb begin
    for (int column = 0; column < ENTRIES; column++) begin
      logic beaten;
      beaten = 1'b0;
      for (int row = 0; row < ENTRIES; row++) begin
        beaten = beaten || (i_queued[row] && older_r[row][column] && (row != column));
      end
      o_oldest[column] = i_queued[column] && !beaten;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_oldest_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_oldest));
  a_oldest_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_queued) == (|o_oldest));
`endif

endmodule
