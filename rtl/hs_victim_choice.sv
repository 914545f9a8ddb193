// Next replacement victim of a small cache, for both outcomes of this cycle's allocation.
module hs_victim_choice #(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input  logic [ENTRIES-1:0] i_free,            // free entries, from registers
    input  logic [ENTRIES-1:0] i_victim_line,     // registered victim, decoded
    input  logic               i_take,            // the registered victim is allocated
    input  logic [INDEX_W-1:0] i_lru_kept,        // pseudo-LRU victim without the allocation
    input  logic [INDEX_W-1:0] i_lru_taken,       // and with it
    input  logic [ENTRIES-1:0] i_lru_line_kept,
    input  logic [ENTRIES-1:0] i_lru_line_taken,
    output logic [INDEX_W-1:0] o_victim,
    output logic [ENTRIES-1:0] o_victim_line
);

  // FREE ENTRIES
  // Both searches run ahead of the allocation, which then only selects one.
  logic [ENTRIES-1:0] free_taken;
  logic [INDEX_W-1:0] free_index_kept;
  logic [INDEX_W-1:0] free_index_taken;
  logic               free_any_kept;
  logic               free_any_taken;

  assign free_taken = i_free & ~i_victim_line;

  hs_first_index #(
      .WIDTH(ENTRIES)
  ) u_free_kept (
      .i_bits (i_free),
      .o_index(free_index_kept),
      .o_any  (free_any_kept)
  );

  hs_first_index #(
      .WIDTH(ENTRIES)
  ) u_free_taken (
      .i_bits (free_taken),
      .o_index(free_index_taken),
      .o_any  (free_any_taken)
  );

  // CHOICE
  // A free entry goes first, else the pseudo-LRU victim. The decoded line is
  // selected from decoded choices.
  always_comb begin
    if (i_take) begin
      o_victim      = free_any_taken ? free_index_taken : i_lru_taken;
      o_victim_line = free_any_taken ? (ENTRIES'(1) << free_index_taken) : i_lru_line_taken;
    end else begin
      o_victim      = free_any_kept ? free_index_kept : i_lru_kept;
      o_victim_line = free_any_kept ? (ENTRIES'(1) << free_index_kept) : i_lru_line_kept;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Unknown inputs are skipped, as in the searches, and so is the start.
  always_comb begin
    if (!$isunknown({i_free, i_victim_line, i_take}) && $time > 0) begin
      if ((i_lru_line_kept == (ENTRIES'(1) << i_lru_kept))
          && (i_lru_line_taken == (ENTRIES'(1) << i_lru_taken))) begin
        assert (o_victim_line == (ENTRIES'(1) << o_victim));
      end
      if ((i_take ? free_taken : i_free) != '0) begin
        assert ((o_victim_line & (i_take ? free_taken : i_free)) != '0);
      end
    end
  end
`endif

endmodule
