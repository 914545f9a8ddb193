// L2 TLB bank: 4 KiB set-associative array, superpage array, fills, miss queue and invalidation.
module hs_l2_bank
  import hs_pkg::VPN_W, hs_pkg::ASID_W, hs_pkg::VMID_W, hs_pkg::PPN_W, hs_pkg::EPOCH_W;
  import hs_pkg::bank_req_t, hs_pkg::walk_ans_t, hs_pkg::bank_rsp_t, hs_pkg::fill_report_t;
  import hs_pkg::inv_t, hs_pkg::fence_t, hs_pkg::entry_tag_t, hs_pkg::xlate_t, hs_pkg::perm_t;
  import hs_pkg::level_e, hs_pkg::LEVEL_4K, hs_pkg::FAULT_NONE, hs_pkg::ctx_tag;
  import hs_pkg::ANSWER_AGE_W, hs_pkg::ANSWER_AGE_LIMIT;
#(
  parameter int unsigned NUM_BANKS  = hs_pkg::NUM_BANKS,
  parameter int unsigned BANK_INDEX = 0,
  parameter int unsigned SETS       = hs_pkg::L2_SETS,
  parameter int unsigned WAYS       = hs_pkg::L2_WAYS,
  parameter int unsigned SUPERPAGES = hs_pkg::L2_SUPERPAGES,
  parameter int unsigned MISS_DEPTH = hs_pkg::BANK_MISS_DEPTH,
  parameter int unsigned HISTORY    = hs_pkg::BANK_HISTORY
) (
  input logic i_clk,
  input logic i_rst_n,

  // SLOT
  output logic      o_slot_open,
  output logic      o_slot_open_next,  // o_slot_open of the next cycle
  input  logic      i_lookup_valid,
  input  bank_req_t i_lookup,
  input  logic      i_fill_valid,
  input  walk_ans_t i_fill,

  // ANSWER
  output logic      o_rsp_valid,
  output bank_rsp_t o_rsp,

  // MISS
  output logic      o_miss_valid,
  input  logic      i_miss_ready,
  output bank_req_t o_miss,

  // FILL REPORT
  output logic         o_fill_report_valid,
  output fill_report_t o_fill_report,

  // INVALIDATION
  input  logic i_inv_valid,
  input  inv_t i_inv,
  output logic o_inv_ack
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned COUNT_W = $clog2(MISS_DEPTH + 1);
  localparam int unsigned STORED_VPN_W = VPN_W - SET_W;

  // One word of a way RAM. The V bit lives in flops beside the valid bit.
  typedef struct packed {
    logic [STORED_VPN_W-1:0] vpn;          // VPN without the set index
    level_e                  guest_level;
    logic                    vs_bare;
    logic [ASID_W-1:0]       asid;
    logic [VMID_W-1:0]       vmid;
    logic                    is_global;
    logic [PPN_W-1:0]        ppn;
    perm_t                   s1_perm;
    perm_t                   g_perm;
  } way_entry_t;

  localparam int unsigned ENTRY_W = $bits(way_entry_t);

  // ENTRY PACKING
  // A way word keeps the VPN without its set index, which the address gives.
  localparam logic [VPN_W-1:0] BANK_MASK = ~({VPN_W{1'b1}} << BANK_W);

  // INPUTS
  logic                       lookup_in;
  logic                       fill_in;
  logic                       fill_write_next;
  entry_tag_t                 lookup_key;
  logic         [  SET_W-1:0] input_set;

  // INVALIDATION CONTROL
  logic         [EPOCH_W-1:0] epoch;
  logic         [EPOCH_W-1:0] epoch_now;
  logic                       inv_active;
  logic                       inv_active_next;
  fence_t                     inv_fence;
  logic                       clear_v0;
  logic                       clear_v1;
  logic                       clear_splintered;
  logic         [   SETS-1:0] set_held;
  logic                       inv_read_plan;
  logic                       inv_read;
  logic         [  SET_W-1:0] inv_read_set;
  logic                       inv_compare;
  logic         [  SET_W-1:0] inv_compare_set;

  // COMPARE STAGE
  logic                       s1_lookup_r;
  bank_req_t                  s1_req_r;
  logic                       s1_fill_r;  // a fill, kept or dropped
  logic                       s1_fill_write_r;  // this slot is the fill's own write
  logic                       s1_history_keep;
  logic                       s1_stored_keep;
  logic                       s1_fill_keep;
  logic                       s1_fill_cache;
  logic                       write_block;
  logic                       sp_write;
  walk_ans_t                  s1_ans_r;
  logic         [  SET_W-1:0] data_set_r;
  logic         [  SET_W-1:0] read_set;
  logic         [  SET_W-1:0] other_set;
  logic         [  SET_W-1:0] lookup_set;
  logic         [   WAYS-1:0] set_v_copy_read;
  logic         [   WAYS-1:0] set_splintered_read;
  logic                       read_now;
  logic         [   WAYS-1:0] set_valid_nxt;
  logic         [   WAYS-1:0] set_valid_r;
  logic         [   WAYS-1:0] set_v_copy_r;
  logic         [   WAYS-1:0] set_splintered_r;
  entry_tag_t                 s1_key;
  logic                       s1_fill_covered;
  logic                       slot_open_r;
  logic                       slot_open_nxt;
  logic                       slot_now_r;  // a lookup or fill may arrive in this cycle

  // 4 KIB ARRAY
  logic         [   WAYS-1:0] valid_r                                                     [SETS];
  logic         [   WAYS-1:0] valid_nxt                                                   [SETS];
  logic         [   WAYS-1:0] v_copy_r                                                    [SETS];
  logic         [   WAYS-1:0] v_copy_nxt                                                  [SETS];
  logic         [   WAYS-1:0] splintered_r                                                [SETS];
  logic         [   WAYS-1:0] splintered_nxt                                              [SETS];
  logic         [   WAYS-1:0] ram_en;
  logic                       ram_we;
  logic         [  SET_W-1:0] ram_addr;
  logic         [ENTRY_W-1:0] ram_wdata;
  way_entry_t                 write_entry;
  logic         [ENTRY_W-1:0] ram_rdata                                                   [WAYS];
  way_entry_t                 way_entry                                                   [WAYS];
  entry_tag_t                 way_tag                                                     [WAYS];
  entry_tag_t                 way_key_tag                                                 [WAYS];
  xlate_t                     way_xlate                                                   [WAYS];
  logic         [   WAYS-1:0] way_match;
  logic         [   WAYS-1:0] way_fence;
  logic         [   WAYS-1:0] way_covered;
  logic         [   WAYS-1:0] way_live;
  logic         [   WAYS-1:0] way_hit;
  logic         [   WAYS-1:0] way_free;
  logic                       hit_4k;
  logic                       free_4k;
  logic         [   WAYS-1:0] hit_first;
  logic         [   WAYS-1:0] free_first;
  logic         [   WAYS-1:0] victim_first;
  logic         [   WAYS-1:0] write_first;
  logic         [   WAYS-1:0] touch_first;
  logic         [  WAY_W-1:0] touch_way;
  logic                       clear_r;  // ways of the last set read that a cleanup covers
  logic         [  SET_W-1:0] clear_set_r;
  logic         [   SETS-1:0] last_set_at_r;  // one-hot, the set read in the last cycle
  logic         [   WAYS-1:0] clear_ways_r;
  logic                       pending_r;  // flop bits of the last fill write
  logic         [   WAYS-1:0] pending_way_r;
  logic                       pending_v_r;
  logic                       pending_splintered_r;
  logic         [  WAY_W-1:0] lru_victim;
  logic                       write_now;
  logic                       read_input;

  // SUPERPAGE ARRAY
  logic                       sp_hit;
  xlate_t                     sp_hit_xlate;

  // OUTCOME
  logic                       hit;
  logic                       answer_hit;
  logic                       miss_push;
  xlate_t                     early_xlate;
  xlate_t                     hit_way_xlate;
  xlate_t                     answer_xlate;
  logic         [COUNT_W-1:0] miss_count;
  logic                       miss_room;
  logic                       rsp_valid_r;
  logic                       rsp_valid_nxt;
  bank_rsp_t                  rsp_r;
  bank_rsp_t                  rsp_nxt;
  logic                       report_valid_r;
  fill_report_t               report_r;

  // INPUT DECODE
  // Every fill that can be cached takes two slots: the compare in the first,
  // the epoch check and the write in the second.
  assign lookup_in = i_rst_n && i_lookup_valid;
  assign fill_in = i_rst_n && i_fill_valid;
  assign fill_write_next = fill_in && (i_fill.result.fault == FAULT_NONE);
  assign lookup_key = ctx_tag(i_lookup.miss.ctx, i_lookup.miss.vpn);
  assign input_set = lookup_in ? i_lookup.miss.vpn[BANK_W+:SET_W] : i_fill.tag.vpn[BANK_W+:SET_W];

  // INVALIDATION CONTROL
  hs_l2_inv_ctrl #(
    .NUM_BANKS (NUM_BANKS),
    .BANK_INDEX(BANK_INDEX),
    .SETS      (SETS),
    .HISTORY   (HISTORY)
  ) u_inv_ctrl (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_inv_valid        (i_inv_valid),
    .i_inv              (i_inv),
    .o_inv_ack          (o_inv_ack),
    .o_epoch            (epoch),
    .o_epoch_now        (epoch_now),
    .o_active           (inv_active),
    .o_active_next      (inv_active_next),
    .o_fence            (inv_fence),
    .o_clear_v0         (clear_v0),
    .o_clear_v1         (clear_v1),
    .o_clear_splintered (clear_splintered),
    .i_set_held         (set_held),
    .i_write_next       (fill_write_next),
    .o_read_plan        (inv_read_plan),
    .o_read             (inv_read),
    .o_read_set         (inv_read_set),
    .o_compare          (inv_compare),
    .o_compare_set      (inv_compare_set),
    .i_fill_epoch       (i_fill.epoch),
    .i_fill_age         (i_fill.age),
    .i_fill_vpn         (i_fill.tag.vpn),
    .i_fill_v           (i_fill.tag.v),
    .i_fill_asid        (i_fill.tag.asid),
    .i_fill_vmid        (i_fill.tag.vmid),
    .i_fill_level       (i_fill.result.xlate.level),
    .i_fill_guest_level (i_fill.result.xlate.guest_level),
    .i_fill_vs_bare     (i_fill.tag.vs_bare),
    .i_fill_global      (i_fill.result.xlate.is_global),
    .i_fill_fault       (i_fill.result.fault != FAULT_NONE),
    .i_fill_fault_level (i_fill.result.fault_level),
    .i_fill_fault_s1_leaf(i_fill.result.fault_s1_leaf),
    .i_check_vpn        (s1_ans_r.tag.vpn),
    .i_check_v          (s1_ans_r.tag.v),
    .i_check_asid       (s1_ans_r.tag.asid),
    .i_check_vmid       (s1_ans_r.tag.vmid),
    .i_check_level      (s1_ans_r.result.xlate.level),
    .i_check_guest_level(s1_ans_r.result.xlate.guest_level),
    .i_check_vs_bare    (s1_ans_r.tag.vs_bare),
    .i_check_global     (s1_ans_r.result.xlate.is_global),
    .i_check_fault      (s1_ans_r.result.fault != FAULT_NONE),
    .i_check_fault_level(s1_ans_r.result.fault_level),
    .i_check_fault_s1_leaf(s1_ans_r.result.fault_s1_leaf),
    .o_fill_keep        (s1_history_keep),
    .o_fill_keep_stored (s1_stored_keep),
    .o_fill_covered     (s1_fill_covered)
  );

  // SLOT
  // The slot after next is offered to the scheduler a cycle ahead, and both
  // sides register the offer. It is closed for a planned set read, and while
  // the lookups that may still arrive could fill the miss queue, counting
  // one in the slot already offered. The slot after a fill that can be
  // cached is left open here, because the scheduler closes it itself.
  logic miss_room_idle;
  logic miss_room_lookup;

  // The room is counted from registers for both values of the lookup valid,
  // which arrives late and only selects.

  always_comb begin
    int unsigned in_flight;
    in_flight        = int'(miss_count) + int'(s1_lookup_r) + int'(slot_open_r) + 1;
    miss_room_idle   = in_flight <= MISS_DEPTH;
    miss_room_lookup = in_flight + 1 <= MISS_DEPTH;
    miss_room        = lookup_in ? miss_room_lookup : miss_room_idle;
  end

  assign slot_open_nxt = !inv_read_plan && miss_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_open_r <= 1'b0;
      slot_now_r  <= 1'b0;
    end else begin
      slot_open_r <= slot_open_nxt;
      slot_now_r  <= slot_open_r;
    end
  end

  assign o_slot_open      = i_rst_n && slot_open_r;
  assign o_slot_open_next = i_rst_n && slot_open_nxt;

  // COMPARE STAGE REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_lookup_r     <= 1'b0;
      s1_fill_r       <= 1'b0;
      s1_fill_write_r <= 1'b0;
    end else begin
      s1_lookup_r     <= lookup_in;
      s1_fill_r       <= fill_in;
      s1_fill_write_r <= fill_write_next;
    end
  end

  // The compare stage words are taken in every offered slot, because the
  // valids arrive too late to enable wide registers.
  always_ff @(posedge i_clk) begin
    if (slot_now_r) begin
      s1_req_r <= i_lookup;
      s1_ans_r <= i_fill;
    end
  end

  // SET STATE
  // The set of the last RAM read, for the lookup or fill or for the set read
  // of an invalidation, is taken with its flop bits as they will be in the
  // compare stage, so that the compare stage needs no set mux. The bits are
  // read from the next state of every set, which the late set index only
  // selects. The lookup valid arrives late, so it selects only after the set
  // muxes.
  assign other_set = inv_read ? inv_read_set : i_fill.tag.vpn[BANK_W+:SET_W];
  assign lookup_set = i_lookup.miss.vpn[BANK_W+:SET_W];
  assign read_set = lookup_in ? lookup_set : other_set;
  assign read_now = inv_read || read_input;
  assign set_v_copy_read = lookup_in ? v_copy_nxt[lookup_set] : v_copy_nxt[other_set];
  assign set_splintered_read = lookup_in ? splintered_nxt[lookup_set] : splintered_nxt[other_set];

  always_comb begin
    set_valid_nxt = lookup_in ? valid_nxt[lookup_set] : valid_nxt[other_set];
    if (inv_compare && (data_set_r == read_set)) begin
      set_valid_nxt = set_valid_nxt & ~way_covered;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_now) begin
      data_set_r       <= read_set;
      set_valid_r      <= set_valid_nxt;
      set_v_copy_r     <= set_v_copy_read;
      set_splintered_r <= set_splintered_read;
    end
  end

  // WAY WORD
  always_comb begin
    write_entry.vpn         = STORED_VPN_W'(((s1_ans_r.tag.vpn >> (BANK_W + SET_W)) << BANK_W)
        | (s1_ans_r.tag.vpn & BANK_MASK));
    write_entry.guest_level = s1_ans_r.result.xlate.guest_level;
    write_entry.vs_bare = s1_ans_r.tag.vs_bare;
    write_entry.asid = s1_ans_r.tag.asid;
    write_entry.vmid = s1_ans_r.tag.vmid;
    write_entry.is_global = s1_ans_r.result.xlate.is_global;
    write_entry.ppn = s1_ans_r.result.xlate.ppn;
    write_entry.s1_perm = s1_ans_r.result.xlate.s1_perm;
    write_entry.g_perm = s1_ans_r.result.xlate.g_perm;
  end

  // RAM SLOT
  // One operation a cycle: the write of a fill, a set read of the
  // invalidation, or the read of this cycle's lookup or fill.
  assign read_input = lookup_in || fill_in;

  always_comb begin
    ram_we    = 1'b0;
    ram_en    = '0;
    ram_addr  = input_set;
    ram_wdata = write_entry;
    if (s1_fill_write_r) begin
      ram_we   = 1'b1;
      ram_addr = data_set_r;
      ram_en   = write_first & {WAYS{write_now}};
    end else if (inv_read) begin
      ram_en   = '1;
      ram_addr = inv_read_set;
    end else if (read_input) begin
      ram_en = '1;
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    hs_ram_1p #(
      .DEPTH(SETS),
      .WIDTH(ENTRY_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en[way]),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata[way])
    );

    assign way_entry[way] = way_entry_t'(ram_rdata[way]);

    always_comb begin
      way_tag[way].vpn           = ((VPN_W'(way_entry[way].vpn) >> BANK_W) << (BANK_W + SET_W))
          | (VPN_W'(data_set_r) << BANK_W) | (VPN_W'(way_entry[way].vpn) & BANK_MASK);
      way_tag[way].v = set_v_copy_r[way];
      way_tag[way].vs_bare = way_entry[way].vs_bare;
      way_tag[way].asid = way_entry[way].asid;
      way_tag[way].vmid = way_entry[way].vmid;
      way_xlate[way].level = LEVEL_4K;
      way_xlate[way].guest_level = way_entry[way].guest_level;
      way_xlate[way].is_global = way_entry[way].is_global;
      way_xlate[way].ppn = way_entry[way].ppn;
      way_xlate[way].s1_perm = way_entry[way].s1_perm;
      way_xlate[way].g_perm = way_entry[way].g_perm;
    end

    // The set index of a compared way is the key's own, so the compare takes
    // it from the key rather than from the set register.
    always_comb begin
      way_key_tag[way]                    = way_tag[way];
      way_key_tag[way].vpn[BANK_W+:SET_W] = s1_key.vpn[BANK_W+:SET_W];
    end

    hs_l2_entry_match u_match (
      .i_key   (s1_key),
      .i_tag   (way_key_tag[way]),
      .i_level (LEVEL_4K),
      .i_global(way_entry[way].is_global),
      .o_match (way_match[way])
    );

    // The one-cycle V=1 clear also takes the Bare VS ways, which the fence
    // itself does not cover, so they count as covered while it runs.
    hs_fence_cover u_fence_match (
      .i_fence        (inv_fence),
      .i_vpn          (way_tag[way].vpn),
      .i_v            (way_tag[way].v),
      .i_asid         (way_tag[way].asid),
      .i_vmid         (way_tag[way].vmid),
      .i_level        (LEVEL_4K),
      .i_guest_level  (way_entry[way].guest_level),
      .i_vs_bare      (way_tag[way].vs_bare && !clear_v1),
      .i_global       (way_entry[way].is_global),
      .i_fault        (1'b0),
      .i_fault_level  (LEVEL_4K),
      .i_fault_s1_leaf(1'b0),
      .o_covered      (way_fence[way])
    );
  end

  // TAG COMPARE
  // Covered entries count as empty until the cleanup is done, for hits and for
  // replacement alike, whether or not a set read has cleared them yet.
  assign s1_key = s1_lookup_r ? ctx_tag(s1_req_r.miss.ctx, s1_req_r.miss.vpn) : s1_ans_r.tag;
  assign way_covered = {WAYS{inv_active}}
      & (way_fence | ({WAYS{clear_splintered}} & set_splintered_r));
  assign way_live = set_valid_r & ~way_covered;
  assign way_hit = way_live & way_match;
  assign way_free = ~way_live;

  hs_first_one #(
    .WIDTH(WAYS)
  ) u_hit_way (
    .i_bits (way_hit),
    .o_first(hit_first),
    .o_any  (hit_4k)
  );

  // FILL WRITE
  // Same tag first, then the lowest empty way, then the pseudo-LRU victim.
  hs_first_one #(
    .WIDTH(WAYS)
  ) u_free_way (
    .i_bits (way_free),
    .o_first(free_first),
    .o_any  (free_4k)
  );

  assign victim_first = WAYS'(1) << lru_victim;
  assign write_first = hit_4k ? hit_first : (free_4k ? free_first : victim_first);

  // FILL CHECK
  // A fill of an older epoch is kept when no broadcast since covers it. It is
  // then answered with the current epoch, so the L1s take it. The write skips
  // the check of a broadcast in this cycle, because that broadcast blocks the
  // write anyway. A fill whose age has reached the limit is dropped.
  assign s1_fill_keep = s1_fill_r && s1_history_keep;
  assign s1_fill_cache = s1_fill_write_r && s1_stored_keep;

  // A kept fill covered by the invalidation still being cleaned up is answered
  // but not cached, so that the result never depends on how far a sweep has
  // got. A broadcast in the write cycle cancels the write, since the
  // one-cycle clears of that broadcast come later.
  assign write_block = i_inv_valid || (inv_active && s1_fill_covered);

  // Splintered 4 KiB entries all go with a V=1 address fence, so none is
  // written during its cleanup.
  assign write_now = s1_fill_cache && (s1_ans_r.result.xlate.level == LEVEL_4K) && !write_block
      && !(clear_splintered && (s1_ans_r.result.xlate.guest_level != LEVEL_4K));
  assign sp_write = s1_fill_cache && (s1_ans_r.result.xlate.level != LEVEL_4K) && !write_block;

  hs_l2_plru #(
    .SETS(SETS),
    .WAYS(WAYS)
  ) u_plru (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_read      (read_now),
    .i_read_set  (other_set),
    .i_lookup    (lookup_in),
    .i_lookup_set(lookup_set),
    .i_set       (data_set_r),
    .o_victim    (lru_victim),
    .i_touch     (write_now || (answer_hit && hit_4k)),
    .i_way       (touch_way)
  );

  assign touch_first = write_now ? write_first : hit_first;

  hs_onehot_index #(
    .WIDTH(WAYS)
  ) u_touch_way (
    .i_one_hot(touch_first),
    .o_index  (touch_way)
  );

  // VALID BITS
  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      valid_nxt[set] = valid_r[set];
      if (clear_v0) begin
        valid_nxt[set] = valid_nxt[set] & v_copy_r[set];
      end
      if (clear_v1) begin
        valid_nxt[set] = valid_nxt[set] & ~v_copy_r[set];
      end
      if (clear_splintered) begin
        valid_nxt[set] = valid_nxt[set] & ~splintered_r[set];
      end
      if (clear_r && last_set_at_r[set]) begin
        valid_nxt[set] = valid_nxt[set] & ~clear_ways_r;
      end
      if (pending_r && last_set_at_r[set]) begin
        valid_nxt[set] = valid_nxt[set] | pending_way_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int set = 0; set < SETS; set++) begin
        valid_r[set] <= '0;
      end
    end else begin
      for (int set = 0; set < SETS; set++) begin
        valid_r[set] <= valid_nxt[set];
      end
    end
  end

  // The covered ways of a set read are cleared in the cycle after the
  // compare, to keep the fence compare of the RAM word off the enables of
  // every set. A read of the set in that cycle takes them from here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else begin
      clear_r <= inv_compare;
    end
  end

  always_ff @(posedge i_clk) begin
    clear_set_r  <= data_set_r;
    clear_ways_r <= way_covered;
  end

  // The set of a clear or a fill's flop write is decoded a cycle early, so
  // that no set register fans out to a compare in every set of the copies.
  always_ff @(posedge i_clk) begin
    for (int set = 0; set < SETS; set++) begin
      last_set_at_r[set] <= data_set_r == SET_W'(set);
    end
  end

  // The flop bits of a fill write are set one cycle after the RAM write, to
  // keep the way choice off the enables of every set. A read of the set in
  // that cycle takes them from the pending registers. No clear can meet them,
  // because a fill write follows neither a broadcast nor a set read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= write_now;
    end
  end

  always_ff @(posedge i_clk) begin
    pending_way_r        <= write_first;
    pending_v_r          <= s1_ans_r.tag.v;
    pending_splintered_r <= s1_ans_r.result.xlate.guest_level != LEVEL_4K;
  end

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      v_copy_nxt[set]     = v_copy_r[set];
      splintered_nxt[set] = splintered_r[set];
      for (int way = 0; way < WAYS; way++) begin
        if (pending_r && last_set_at_r[set] && pending_way_r[way]) begin
          v_copy_nxt[set][way]     = pending_v_r;
          splintered_nxt[set][way] = pending_splintered_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int set = 0; set < SETS; set++) begin
      v_copy_r[set]     <= v_copy_nxt[set];
      splintered_r[set] <= splintered_nxt[set];
    end
  end

  // HELD SETS
  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      set_held[set] = valid_nxt[set] != '0;
    end
  end

  // SUPERPAGE ARRAY
  hs_l2_superpages #(
    .SUPERPAGES(SUPERPAGES)
  ) u_superpages (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_key               (lookup_key),
    .i_compare_fill_key  (i_fill.tag),
    .i_compare_fill_level(i_fill.result.xlate.level),
    .i_compare           (read_input),
    .o_hit               (sp_hit),
    .o_hit_xlate         (sp_hit_xlate),
    .i_fill              (sp_write),
    .i_fill_key          (s1_ans_r.tag),
    .i_fill_xlate        (s1_ans_r.result.xlate),
    .i_inv_start         (i_rst_n && i_inv_valid),
    .i_inv_new_fence     (i_inv.fence),
    .i_inv_active        (inv_active),
    .i_inv_active_next   (inv_active_next)
  );

  // OUTCOME
  // A 4 KiB hit is taken ahead of a superpage hit. A refetch always misses.
  assign hit         = hit_4k || sp_hit;
  assign answer_hit  = s1_lookup_r && !s1_req_r.miss.refetch && hit;
  assign miss_push   = s1_lookup_r && (s1_req_r.miss.refetch || !hit);

  // ANSWER WORD
  // The word is taken for every lookup or fill, so that the late hit and keep
  // decisions drive only the valid. The translation is chosen ahead of the
  // tag compare between the fill and the superpage hit, and the one-hot 4 KiB
  // hit then takes a way instead.
  assign early_xlate = s1_fill_r ? s1_ans_r.result.xlate : sp_hit_xlate;

  always_comb begin
    hit_way_xlate = '0;
    for (int way = 0; way < WAYS; way++) begin
      hit_way_xlate = hit_way_xlate | (way_xlate[way] & {$bits(xlate_t) {hit_first[way]}});
    end
  end

  assign answer_xlate = (hit_4k && !s1_fill_r) ? hit_way_xlate : early_xlate;

  always_comb begin
    rsp_valid_nxt = answer_hit || s1_fill_keep;
    rsp_nxt       = '0;
    if (s1_fill_r) begin
      rsp_nxt.waiters   = s1_ans_r.waiters;
      rsp_nxt.epoch     = epoch_now;
      rsp_nxt.from_walk = 1'b1;
      rsp_nxt.result    = s1_ans_r.result;
    end else begin
      rsp_nxt.waiters.valid[s1_req_r.port] = 1'b1;
      rsp_nxt.waiters.mshr[s1_req_r.port]  = s1_req_r.miss.mshr;
      rsp_nxt.epoch                        = epoch;
      rsp_nxt.result.fault                 = FAULT_NONE;
    end
    rsp_nxt.result.xlate = answer_xlate;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r    <= 1'b0;
      report_valid_r <= 1'b0;
    end else begin
      rsp_valid_r    <= rsp_valid_nxt;
      report_valid_r <= s1_fill_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_lookup_r || s1_fill_r) begin
      rsp_r <= rsp_nxt;
    end
    if (s1_fill_r) begin
      report_r.entry   <= s1_ans_r.entry;
      report_r.dropped <= !s1_fill_keep;
    end
  end

  assign o_rsp_valid         = i_rst_n && rsp_valid_r;
  assign o_rsp               = rsp_r;
  assign o_fill_report_valid = i_rst_n && report_valid_r;
  assign o_fill_report       = report_r;

  // MISS QUEUE
  hs_l2_miss_queue #(
    .DEPTH(MISS_DEPTH)
  ) u_miss_queue (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_write   (s1_lookup_r),
    .i_push    (miss_push),
    .i_push_req(s1_req_r),
    .o_valid   (o_miss_valid),
    .i_ready   (i_miss_ready),
    .o_req     (o_miss),
    .o_count   (miss_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ENTRY_W <= 128)
    else $fatal(1, "hs_l2_bank: a way word must fit two 64-bit macros");
    assert ((SETS >= 2) && ((SETS & (SETS - 1)) == 0) && ((NUM_BANKS & (NUM_BANKS - 1)) == 0))
    else $fatal(1, "hs_l2_bank: SETS and NUM_BANKS must be powers of two");
    assert (MISS_DEPTH >= 2)
    else $fatal(1, "hs_l2_bank: the miss queue needs two slots");
  end

  // A fill reaches its home bank, and its one-hot bank field says so.
  a_fill_home :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_fill_r |-> s1_ans_r.bank == (hs_pkg::NUM_BANKS)'(1 << BANK_INDEX));

  a_slot_respected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_lookup_valid || i_fill_valid) |-> $past(
    o_slot_open
  ))
  else $error("hs_l2_bank: lookup or fill in a closed slot");

  a_lookup_or_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_lookup_valid && i_fill_valid))
  else $error("hs_l2_bank: lookup and fill in one slot");

  a_one_ram_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
    {s1_fill_write_r, inv_read, read_input}
  ))
  else $error("hs_l2_bank: two RAM operations in one slot");

  a_lookup_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_in |=> (answer_hit != miss_push))
  else $error("hs_l2_bank: lookup without exactly one answer or miss");

  a_fill_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_fill_keep |-> ##1 o_rsp_valid && o_rsp.from_walk && (o_rsp.epoch == epoch))
  else $error("hs_l2_bank: kept fill not answered with the current epoch");

  a_answer_has_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> ($past(
    lookup_in, 2
  ) || $past(
    s1_fill_keep
  )))
  else $error("hs_l2_bank: answer without a lookup or fill");

  a_set_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_lookup_r || s1_fill_r || inv_compare) |-> (set_valid_r
      == (valid_r[data_set_r] & ~((clear_r && (clear_set_r == data_set_r)) ? clear_ways_r : '0)))
      && (set_v_copy_r === v_copy_r[data_set_r])
      && (set_splintered_r === splintered_r[data_set_r]))
  else $error("hs_l2_bank: set state taken at the read differs from the flops");

  a_key_in_read_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_lookup_r || s1_fill_r) |-> (s1_key.vpn[BANK_W+:SET_W] == data_set_r))
  else $error("hs_l2_bank: compared key outside the set that was read");

  a_pending_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r |-> !clear_v0 && !clear_v1 && !inv_compare && !clear_r && !write_now
      && !(clear_splintered && pending_splintered_r))
  else $error("hs_l2_bank: pending flop write meets a clear or another write");

  a_compare_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inv_compare |-> (data_set_r == inv_compare_set))
  else $error("hs_l2_bank: set compare on another set than the invalidation read");

  a_fill_slot_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_fill_write_r |-> !lookup_in && !fill_in && !inv_read)
  else $error("hs_l2_bank: the slot of a fill write was given away");

  a_slot_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_lookup_valid || i_fill_valid) |-> slot_now_r)
  else $error("hs_l2_bank: lookup or fill outside an offered slot");

  a_nothing_after_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_write_next |=> !i_lookup_valid && !i_fill_valid)
  else $error("hs_l2_bank: lookup or fill in the cycle after a fill that can be cached");

  a_slot_closed_for_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_read |-> $past(!o_slot_open))
  else $error("hs_l2_bank: set read in a slot that was offered");

  // The distance is taken modulo the epoch range. A fill sixteen or more
  // broadcasts old would pass here, which the age field rules out.
  logic [EPOCH_W-1:0] check_distance;

  assign check_distance = epoch - s1_ans_r.epoch;

  a_fill_within_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_fill_r && (s1_ans_r.age < ANSWER_AGE_W'(ANSWER_AGE_LIMIT)) |-> (int'(check_distance) <= HISTORY))
  else
    $error(
      "hs_l2_bank: fill %0d broadcasts old with age %0d reached the epoch check",
      check_distance,
      s1_ans_r.age
    );

  a_old_fill_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_fill_r && (s1_ans_r.age >= ANSWER_AGE_W'(ANSWER_AGE_LIMIT)) |-> !s1_fill_keep && !s1_stored_keep)
  else $error("hs_l2_bank: fill at the age limit kept");

  a_fill_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_in |-> ##2 o_fill_report_valid)
  else $error("hs_l2_bank: fill without a report");

  a_report_has_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_report_valid |-> $past(
    fill_in, 2
  ))
  else $error("hs_l2_bank: report without a fill");

  // A take by the tracker gives room for one lookup in the next cycle, and
  // a slot closed for a set read keeps its room until it is offered. The
  // longest run of the miss path then follows the tracker's takes.
  a_room_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_miss_valid && i_miss_ready |=> miss_room)
  else $error("hs_l2_bank: no room for a lookup after the tracker took a miss");

  a_room_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_room && !slot_open_nxt |=> miss_room)
  else $error("hs_l2_bank: room for a lookup lost while the slot was closed");

  a_miss_never_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    miss_push |-> (miss_count != COUNT_W'(MISS_DEPTH)))
  else $error("hs_l2_bank: miss pushed into a full queue");
`endif

endmodule
