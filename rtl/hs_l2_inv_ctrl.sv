// Invalidation control of one L2 bank: epoch, coverage mode, set reads and acknowledge.
module hs_l2_inv_ctrl
  import hs_pkg::EPOCH_W, hs_pkg::PAGE_OFFSET_W, hs_pkg::inv_t, hs_pkg::fence_t;
  import hs_pkg::FENCE_SFENCE_VMA, hs_pkg::FENCE_HFENCE_VVMA, hs_pkg::FENCE_HFENCE_GVMA;
#(
  parameter  int unsigned NUM_BANKS = hs_pkg::NUM_BANKS,
  parameter  int unsigned SETS      = hs_pkg::L2_SETS,
  localparam int unsigned BANK_W    = $clog2(NUM_BANKS),
  localparam int unsigned SET_W     = $clog2(SETS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // BROADCAST
  input  logic i_inv_valid,
  input  inv_t i_inv,
  output logic o_inv_ack,

  // EPOCH
  output logic [EPOCH_W-1:0] o_epoch,     // adopted at the end of a broadcast cycle
  output logic [EPOCH_W-1:0] o_epoch_now, // including a broadcast in this cycle

  // CLEANUP
  output logic   o_active,           // hits and fills are checked against o_fence
  output fence_t o_fence,
  output logic   o_clear_v0,
  output logic   o_clear_v1,
  output logic   o_clear_splintered,

  // SET READS
  input  logic             i_write_next,  // a fill write owns the next slot
  output logic             o_read_want,   // a set read wants the next slot
  output logic             o_read,        // a set read owns this slot
  output logic [SET_W-1:0] o_read_set,
  output logic             o_compare,     // tags of the last set read are compared
  output logic [SET_W-1:0] o_compare_set
);

  typedef enum logic [1:0] {
    CLEANUP_CLEAR_V0 = 2'd0,  // every V=0 entry, through the V copies
    CLEANUP_CLEAR_V1 = 2'd1,  // every V=1 entry, through the V copies
    CLEANUP_ADDRESS  = 2'd2,  // one set read, splintered entries for V=1
    CLEANUP_SWEEP    = 2'd3   // every set, one read every other cycle
  } cleanup_e;

  logic     [EPOCH_W-1:0] epoch_r;
  logic     [EPOCH_W-1:0] epoch_nxt;
  fence_t                 fence_r;
  fence_t                 fence_nxt;
  cleanup_e               cleanup_r;
  cleanup_e               cleanup_nxt;
  cleanup_e               cleanup_start;
  logic                   active_r;
  logic                   active_nxt;
  logic                   read_pending_r;
  logic                   read_pending_nxt;
  logic                   read_r;
  logic                   read_nxt;
  logic     [  SET_W-1:0] read_set_r;
  logic     [  SET_W-1:0] read_set_nxt;
  logic                   compare_r;
  logic                   compare_nxt;
  logic                   compare_last_r;
  logic                   compare_last_nxt;
  logic     [  SET_W-1:0] compare_set_r;
  logic     [  SET_W-1:0] compare_set_nxt;
  logic                   ack_r;
  logic                   ack_nxt;
  logic                   start;
  logic                   start_read;
  logic                   read_last;
  logic                   finish;
  logic     [  SET_W-1:0] address_set;

  // DECODE
  assign start       = i_rst_n && i_inv_valid;
  assign address_set = i_inv.fence.addr[PAGE_OFFSET_W+BANK_W+:SET_W];

  always_comb begin
    cleanup_start = CLEANUP_SWEEP;
    if (i_inv.fence.has_addr && ((i_inv.fence.kind == FENCE_SFENCE_VMA)
        || (i_inv.fence.kind == FENCE_HFENCE_VVMA))) begin
      cleanup_start = CLEANUP_ADDRESS;
    end else if ((i_inv.fence.kind == FENCE_SFENCE_VMA) && !i_inv.fence.has_addr
        && !i_inv.fence.has_asid) begin
      cleanup_start = CLEANUP_CLEAR_V0;
    end else if (((i_inv.fence.kind == FENCE_HFENCE_GVMA) && !i_inv.fence.has_vmid)
        || ((i_inv.fence.kind == FENCE_HFENCE_VVMA) && !i_inv.fence.has_addr
        && !i_inv.fence.has_asid && !i_inv.fence.has_vmid)) begin
      cleanup_start = CLEANUP_CLEAR_V1;
    end
  end

  assign start_read = start && ((cleanup_start == CLEANUP_ADDRESS)
      || (cleanup_start == CLEANUP_SWEEP));

  // SET READ SEQUENCE
  // A sweep never reads in two cycles running, so that lookups and fills
  // keep every other slot. A fill write takes precedence and delays the read.
  assign o_read_want = start_read || (read_pending_r && !read_r);
  assign read_nxt = o_read_want && !i_write_next;
  assign read_last = (cleanup_r == CLEANUP_ADDRESS) || (read_set_r == SET_W'(SETS - 1));

  always_comb begin
    read_pending_nxt = read_pending_r;
    read_set_nxt     = read_set_r;
    compare_nxt      = 1'b0;
    compare_set_nxt  = read_set_r;
    compare_last_nxt = read_last;
    if (read_r) begin
      compare_nxt  = 1'b1;
      read_set_nxt = read_set_r + 1'b1;
      if (read_last) begin
        read_pending_nxt = 1'b0;
      end
    end
    if (start_read) begin
      read_pending_nxt = 1'b1;
      read_set_nxt     = (cleanup_start == CLEANUP_ADDRESS) ? address_set : '0;
    end
  end

  // CLEANUP STATE
  assign finish = (active_r && ((cleanup_r == CLEANUP_CLEAR_V0) || (cleanup_r == CLEANUP_CLEAR_V1)))
      || (compare_r && compare_last_r);

  always_comb begin
    epoch_nxt   = epoch_r;
    fence_nxt   = fence_r;
    cleanup_nxt = cleanup_r;
    active_nxt  = active_r && !finish;
    ack_nxt     = finish;
    if (start) begin
      epoch_nxt   = i_inv.epoch;
      fence_nxt   = i_inv.fence;
      cleanup_nxt = cleanup_start;
      active_nxt  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r        <= '0;
      cleanup_r      <= CLEANUP_SWEEP;
      active_r       <= 1'b0;
      read_pending_r <= 1'b0;
      read_r         <= 1'b0;
      read_set_r     <= '0;
      compare_r      <= 1'b0;
      compare_last_r <= 1'b0;
      compare_set_r  <= '0;
      ack_r          <= 1'b0;
    end else begin
      epoch_r        <= epoch_nxt;
      cleanup_r      <= cleanup_nxt;
      active_r       <= active_nxt;
      read_pending_r <= read_pending_nxt;
      read_r         <= read_nxt;
      read_set_r     <= read_set_nxt;
      compare_r      <= compare_nxt;
      compare_last_r <= compare_last_nxt;
      compare_set_r  <= compare_set_nxt;
      ack_r          <= ack_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    fence_r <= fence_nxt;
  end

  // OUTPUTS
  assign o_inv_ack          = i_rst_n && ack_r;
  assign o_epoch            = epoch_r;
  assign o_epoch_now        = start ? i_inv.epoch : epoch_r;
  assign o_active           = active_r;
  assign o_fence            = fence_r;
  assign o_clear_v0         = active_r && (cleanup_r == CLEANUP_CLEAR_V0);
  assign o_clear_v1         = active_r && (cleanup_r == CLEANUP_CLEAR_V1);
  assign o_clear_splintered = active_r && (fence_r.kind == FENCE_HFENCE_VVMA) && fence_r.has_addr;
  assign o_read             = read_r;
  assign o_read_set         = read_set_r;
  assign o_compare          = compare_r;
  assign o_compare_set      = compare_set_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inv_valid |-> !active_r)
  else $error("hs_l2_inv_ctrl: broadcast before the previous one was acknowledged");

  a_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ack_r |-> !active_r && !read_pending_r && !compare_r)
  else $error("hs_l2_inv_ctrl: acknowledge with cleanup still running");

  a_ack_follows_cleanup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_nxt |-> active_r)
  else $error("hs_l2_inv_ctrl: acknowledge without a broadcast");

  a_read_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> active_r)
  else $error("hs_l2_inv_ctrl: set read outside a cleanup");

  a_fence_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inv_valid |-> (i_inv.fence.kind inside {FENCE_SFENCE_VMA, FENCE_HFENCE_VVMA, FENCE_HFENCE_GVMA}))
  else $error("hs_l2_inv_ctrl: unknown fence kind");
`endif

endmodule
