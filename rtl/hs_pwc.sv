// VS-stage walk cache of 64-byte page-table lines with a valid bit per non-leaf PTE.
module hs_pwc
  import hs_pkg::*;
  import hs_walk_pkg::*;
#(
    parameter  int unsigned ENTRIES = 64,
    localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP
    // The key and slot are compared one cycle before the hits are used.
    input  pwc_key_t              i_lookup_key,
    input  logic     [SLOT_W-1:0] i_lookup_slot,
    output logic                  o_line_hit,
    output logic                  o_line_busy,    // the line is being filled
    output logic                  o_slot_hit,     // the slot holds a usable pointer
    input  logic                  i_read,         // take the slot hit
    input  logic     [SLOT_W-1:0] i_read_slot,
    output logic     [  XLEN-1:0] o_read_pte,     // two cycles after i_read

    // FILL
    input  logic                   i_alloc,
    input  pwc_key_t               i_alloc_key,
    output logic                   o_alloc_ok,
    output logic     [INDEX_W-1:0] o_alloc_line,
    input  logic                   i_release,      // the last cycle's allocation is withdrawn
    input  logic                   i_write,
    input  logic     [INDEX_W-1:0] i_write_line,
    input  logic     [ SLOT_W-1:0] i_write_slot,
    input  logic     [   XLEN-1:0] i_write_pte,
    input  logic                   i_write_last,
    input  logic                   i_write_commit,

    // INVALIDATION
    // An address fence leaves this cache alone, so the address is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   i_inv_valid,
    input fence_t i_fence
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned PPN_LSB = 10;
  localparam int unsigned GLOBAL_BIT = 5;
  localparam int unsigned DATA_W = PPN_W + 1;  // pointer PPN and global bit

  // LINES
  logic     [ENTRIES-1:0]            valid_r;
  logic     [ENTRIES-1:0]            filling_r;
  pwc_key_t [ENTRIES-1:0]            key_r;
  logic     [ENTRIES-1:0][SLOTS-1:0] slot_valid_r;
  logic     [ENTRIES-1:0]            stale_r;  // covered by a broadcast while filled

  // ALLOCATION
  // A free line goes first, else the pseudo-LRU victim. A victim that is
  // still being filled refuses the new line, which is then not cached. The
  // victim is chosen a cycle ahead and registered, decoded as well, which
  // keeps the choice off the allocation path.
  logic     [ENTRIES-1:0]            valid_nxt;
  logic     [ENTRIES-1:0]            filling_nxt;
  logic     [ENTRIES-1:0]            free_kept;  // free lines without an allocation
  logic     [INDEX_W-1:0]            lru_kept;
  logic     [INDEX_W-1:0]            lru_taken;
  logic     [ENTRIES-1:0]            lru_line_kept;
  logic     [ENTRIES-1:0]            lru_line_taken;
  logic     [INDEX_W-1:0]            victim_r;
  logic     [ENTRIES-1:0]            victim_line_r;  // victim_r decoded
  logic     [INDEX_W-1:0]            victim_nxt;
  logic     [ENTRIES-1:0]            victim_line_nxt;
  logic                              alloc_take;
  logic     [ENTRIES-1:0]            alloc_here;
  logic     [ENTRIES-1:0]            commit_here;
  logic     [ENTRIES-1:0]            done_here;
  logic     [ENTRIES-1:0]            release_here;
  logic     [ENTRIES-1:0]            inv_clear;

  assign o_alloc_ok   = ~|(filling_r & victim_line_r);
  assign o_alloc_line = victim_r;
  assign alloc_take   = i_alloc && o_alloc_ok;

  always_comb begin
    alloc_here = victim_line_r & {ENTRIES{alloc_take}};
  end

  // The next victim is found for both outcomes of the allocation, which
  // then only selects one, and its decoded copy is selected from decoded
  // choices. Free lines are taken from the registers alone, so a line that
  // ends its fill, is released or is invalidated counts as free one cycle
  // later. An allocation in that cycle can therefore take a valid line while
  // a free one waits.
  assign free_kept = ~(valid_r | filling_r);

  hs_victim_choice #(
      .ENTRIES(ENTRIES)
  ) u_victim (
      .i_free          (free_kept),
      .i_victim_line   (victim_line_r),
      .i_take          (alloc_take),
      .i_lru_kept      (lru_kept),
      .i_lru_taken     (lru_taken),
      .i_lru_line_kept (lru_line_kept),
      .i_lru_line_taken(lru_line_taken),
      .o_victim        (victim_nxt),
      .o_victim_line   (victim_line_nxt)
  );

  // LOOKUP
  // A line is allocated when its read is issued, about a memory latency
  // before its first beat is written, so a read of its old contents after
  // an earlier hit is long done. Walks that find the line being filled read
  // single PTEs instead of a second copy of the line. The compare result is
  // registered. A line allocated or invalidated in the compare cycle drops
  // out, and a line allocated then for the same key counts as being filled.
  logic [ENTRIES-1:0] key_match;
  logic [ENTRIES-1:0] line_match;
  logic [ENTRIES-1:0] slot_match;
  logic               line_busy;
  logic [ENTRIES-1:0] line_match_r;
  logic [ENTRIES-1:0] slot_match_r;
  logic               line_busy_r;
  logic [INDEX_W-1:0] hit_line;

  for (genvar line = 0; line < ENTRIES; line++) begin : g_match
    assign key_match[line]  = (key_r[line] == i_lookup_key);
    assign line_match[line] = valid_r[line] && key_match[line];
    assign slot_match[line] = line_match[line] && slot_valid_r[line][i_lookup_slot];
  end

  assign line_busy = (|(filling_r & key_match)) || (alloc_take && (i_alloc_key == i_lookup_key));

  always_ff @(posedge i_clk) begin
    line_match_r <= line_match & ~alloc_here & ~inv_clear;
    slot_match_r <= slot_match & ~alloc_here & ~inv_clear;
    line_busy_r  <= line_busy;
  end

  hs_first_index #(
      .WIDTH(ENTRIES)
  ) u_hit_line (
      .i_bits (slot_match_r),
      .o_index(hit_line),
      .o_any  (o_slot_hit)
  );

  assign o_line_hit  = |line_match_r;
  assign o_line_busy = line_busy_r;

  // INVALIDATION
  // A broadcast clears the valid lines it covers and marks the covered lines
  // being filled, whose data may have been read before it. A marked line is
  // not committed. The allocation cycle is not judged, because the line's
  // read is issued later.

  for (genvar line = 0; line < ENTRIES; line++) begin : g_inv
    logic asid_match;
    logic vmid_match;

    assign asid_match = !i_fence.has_asid || (i_fence.asid == key_r[line].asid);
    assign vmid_match = !i_fence.has_vmid || (i_fence.vmid == key_r[line].vmid);

    always_comb begin
      inv_clear[line] = 1'b0;
      if (i_inv_valid) begin
        case (i_fence.kind)
          FENCE_SFENCE_VMA: begin
            inv_clear[line] = !i_fence.has_addr && !key_r[line].v && asid_match;
          end
          FENCE_HFENCE_VVMA: begin
            inv_clear[line] = !i_fence.has_addr && key_r[line].v && vmid_match && asid_match;
          end
          FENCE_HFENCE_GVMA: begin
            inv_clear[line] = key_r[line].v && vmid_match;
          end
          default: begin
            inv_clear[line] = 1'b1;
          end
        endcase
      end
    end
  end

  // WRITE STAGE
  logic               write_valid_r;
  logic [INDEX_W-1:0] write_line_r;
  logic [ SLOT_W-1:0] write_slot_r;
  logic [   XLEN-1:0] write_pte_r;
  logic               write_last_r;
  logic               write_commit_r;
  logic               write_pointer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= i_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      write_line_r   <= i_write_line;
      write_slot_r   <= i_write_slot;
      write_pte_r    <= i_write_pte;
      write_last_r   <= i_write_last;
      write_commit_r <= i_write_commit;
    end
  end

  // Only a valid non-leaf PTE is usable, since an address fence leaves this
  // cache alone and a cached leaf or invalid PTE would outlive it.
  logic write_fault;
  logic [PPN_W-1:0] write_ppn;
  perm_t write_perm;
  logic write_global;

  hs_walk_pte_check u_pte_check (
      .i_pte    (write_pte_r),
      .i_level  (key_r[write_line_r].level),
      .i_g_stage(1'b0),
      .o_fault  (write_fault),
      .o_pointer(write_pointer),
      .o_ppn    (write_ppn),
      .o_perm   (write_perm),
      .o_global (write_global)
  );

  always_comb begin
    done_here = '0;
    done_here[write_line_r] = write_valid_r && write_last_r;
    commit_here = done_here & {ENTRIES{write_commit_r}} & ~stale_r & ~inv_clear;
  end

  // RELEASE
  logic [INDEX_W-1:0] alloc_line_r;

  always_ff @(posedge i_clk) begin
    if (alloc_take) begin
      alloc_line_r <= victim_r;
    end
  end

  always_comb begin
    release_here = '0;
    release_here[alloc_line_r] = i_release;
  end

  // LINE STATE
  assign valid_nxt   = (valid_r & ~inv_clear & ~alloc_here) | commit_here;
  assign filling_nxt = (filling_r & ~done_here & ~release_here) | alloc_here;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      filling_r <= '0;
      stale_r <= '0;
      victim_r <= '0;
      victim_line_r <= ENTRIES'(1);
    end else begin
      valid_r <= valid_nxt;
      filling_r <= filling_nxt;
      stale_r <= (stale_r | (filling_r & inv_clear)) & ~alloc_here;
      victim_r <= victim_nxt;
      victim_line_r <= victim_line_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int line = 0; line < ENTRIES; line++) begin
      if (alloc_here[line]) begin
        key_r[line]        <= i_alloc_key;
        slot_valid_r[line] <= '0;
      end
    end
    if (write_valid_r) begin
      slot_valid_r[write_line_r][write_slot_r] <= write_pointer;
    end
  end

  // DATA
  // One RAM per slot, so a beat is written while another slot is read.
  // The hit is touched in the cycle after it is taken, from the RAM address
  // register.
  logic                           read_valid_r;
  logic [INDEX_W-1:0]             read_line_r;
  logic [ SLOT_W-1:0]             read_slot_r;
  logic [ SLOT_W-1:0]             out_slot_r;
  logic [  SLOTS-1:0][DATA_W-1:0] read_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      read_line_r <= hit_line;
      read_slot_r <= i_read_slot;
    end
    if (read_valid_r) begin
      out_slot_r <= read_slot_r;
    end
  end

  hs_pwc_plru #(
      .ENTRIES(ENTRIES)
  ) u_plru (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_victim_taken     (lru_taken),
      .o_victim_kept      (lru_kept),
      .o_victim_line_taken(lru_line_taken),
      .o_victim_line_kept (lru_line_kept),
      .i_hit_touch        (read_valid_r),
      .i_hit_index        (read_line_r),
      .i_alloc_touch      (alloc_take),
      .i_alloc_index      (victim_r)
  );

  // Reset gates the enables, since the registers behind them are unknown
  // until the first reset edge.
  logic ram_read;
  logic ram_write;

  assign ram_read  = i_rst_n && read_valid_r;
  assign ram_write = i_rst_n && write_valid_r;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_ram
    hs_ram_2p #(
        .DEPTH(ENTRIES),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (ram_read && (read_slot_r == SLOT_W'(slot))),
        .i_raddr(read_line_r),
        .o_rdata(read_data[slot]),
        .i_we   (ram_write && (write_slot_r == SLOT_W'(slot))),
        .i_waddr(write_line_r),
        .i_wdata({write_global, write_ppn})
    );
  end

  always_comb begin
    o_read_pte                 = '0;
    o_read_pte[0]              = 1'b1;
    o_read_pte[GLOBAL_BIT]     = read_data[out_slot_r][PPN_W];
    o_read_pte[PPN_LSB+:PPN_W] = read_data[out_slot_r][PPN_W-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> o_slot_hit)
  else $error("walk cache read without a hit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    victim_line_r == (ENTRIES'(1) << victim_r))
  else $error("decoded victim differs from the victim");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> filling_r[alloc_line_r])
  else $error("release of a line that is not being filled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> $past(alloc_take))
  else $error("release without an allocation in the cycle before");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write |-> (filling_r[i_write_line] || alloc_here[i_write_line]))
  else $error("write to a line that is not being filled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)~|(valid_r & filling_r))
  else $error("a line is valid while it is filled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (read_valid_r && write_valid_r) |-> !((read_line_r == write_line_r)
                                         && (read_slot_r == write_slot_r)))
  else $error("read of a word in the cycle it is written");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_valid_r && write_pointer) |-> (write_perm == '0) && !write_fault)
  else $error("a usable slot is not a plain pointer");
`endif

endmodule
