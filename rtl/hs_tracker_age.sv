// Age matrix that picks the oldest of a set of queued entries.
module hs_tracker_age #(
    parameter int unsigned ENTRIES = 32
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [ENTRIES-1:0] i_enqueue,  // entries that join the queue this cycle
    input  logic [ENTRIES-1:0] i_queued,   // entries in the queue now
    output logic [ENTRIES-1:0] o_oldest
);

  // Row i, column j set means entry i was queued before entry j. The bits need
  // no reset because an entry rewrites its own row and column whenever it is
  // queued, and only pairs of queued entries are ever read.
  logic [ENTRIES-1:0][ENTRIES-1:0] older_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_nxt;
  logic [ENTRIES-1:0]              enqueue_r;  // queued on the last edge, younger than all others
  logic [ENTRIES-1:0]              settled;
  logic [ENTRIES-1:0]              settled_oldest;
  logic [ENTRIES-1:0]              recent;
  logic [ENTRIES-1:0]              recent_seen;

  // UPDATE
  // The matrix takes the entries queued on the last edge, a cycle late, which
  // keeps it off the allocation path. Entries queued in the same cycle are
  // ordered by index.
  always_comb begin
    older_nxt = older_r;
    for (int row = 0; row < ENTRIES; row++) begin
      for (int column = 0; column < ENTRIES; column++) begin
        if (enqueue_r[row]) begin
          older_nxt[row][column] = enqueue_r[column] && (row < column);
        end else if (enqueue_r[column]) begin
          older_nxt[row][column] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    older_r <= older_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enqueue_r <= '0;
    end else begin
      enqueue_r <= i_enqueue;
    end
  end

  // OLDEST SELECT
  // Entries not yet in the matrix lose to every other queued entry.
  assign settled = i_queued & ~enqueue_r;
  assign recent  = i_queued & enqueue_r;

  always_comb begin
    for (int column = 0; column < ENTRIES; column++) begin
      logic beaten;
      beaten = 1'b0;
      for (int row = 0; row < ENTRIES; row++) begin
        beaten = beaten || (settled[row] && older_r[row][column] && (row != column));
      end
      settled_oldest[column] = settled[column] && !beaten;
    end
  end

  always_comb begin
    recent_seen = recent << 1;
    for (int shift = 1; shift < ENTRIES; shift = shift * 2) begin
      recent_seen = recent_seen | (recent_seen << shift);
    end
  end

  assign o_oldest = (|settled) ? settled_oldest : (recent & ~recent_seen);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_oldest_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_oldest));
  a_recent_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (enqueue_r & ~i_queued) == '0);
  a_oldest_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_queued) == (|o_oldest));
`endif

endmodule
