// Formal harness of the whole block at two cores, two banks and two walkers.
module hs_tlb_formal
  import hs_pkg::*;
#(
    parameter  int unsigned NUM_CORES       = 2,
    parameter  int unsigned NUM_BANKS       = 2,
    parameter  int unsigned NUM_WALKERS     = 2,
    parameter  int unsigned L1_ENTRIES      = 2,
    parameter  int unsigned MSHRS           = 1,
    parameter  int unsigned L2_SETS         = 2,
    parameter  int unsigned L2_WAYS         = 2,
    parameter  int unsigned L2_SUPERPAGES   = 2,
    parameter  int unsigned BANK_MISS_DEPTH = 2,
    parameter  int unsigned TRACKER_ENTRIES = 2,
    parameter  int unsigned PENDING_DEPTH   = 2,
    parameter  int unsigned PWC_ENTRIES     = 4,  // the pseudo-LRU takes four or more
    parameter  int unsigned GTLB_ENTRIES    = 4,
    parameter  int unsigned ANSWER_BOUND    = 80,
    parameter  int unsigned GRANT_BOUND     = 71,  // the scheduler's guarantee at this size
    localparam int unsigned NUM_PORTS       = 2 * NUM_CORES,
    parameter  bit          FETCH_PORTS     = 1'b1,  // instruction ports send lookups
    parameter  bit          FENCES          = 1'b1,  // the watched PTE changes and core 0 fences
    localparam int unsigned TAG_BITS        = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    input logic [NUM_PORTS-1:0]               i_lookup_valid,
    input logic [NUM_PORTS-1:0]               i_lookup_page,
    input logic                               i_fence_valid,
    input logic                               i_change  // the watched PTE takes its new value
);

  localparam int unsigned TAGS = 1 << TAG_BITS;

  // The tracker's entries and pending slots cover every L1 MSHR, half each
  // as at full size, so its intake never waits for room.
  if (TRACKER_ENTRIES + PENDING_DEPTH < NUM_PORTS * MSHRS || TRACKER_ENTRIES != PENDING_DEPTH) begin : g_cover_size
    $error("hs_tlb_formal: tracker entries and pending slots must cover every L1 MSHR");
  end
  localparam int unsigned AGE_W = 8;
  localparam logic [PPN_W-1:0] ROOT = PPN_W'('h100);
  localparam logic [PPN_W-1:0] TABLE_1 = PPN_W'('h101);
  localparam logic [PPN_W-1:0] TABLE_0 = PPN_W'('h102);
  localparam logic [PPN_W-1:0] FRAME_OLD = PPN_W'('h001);  // watched leaf before the change
  localparam logic [PPN_W-1:0] FRAME_NEW = PPN_W'('h002);  // watched leaf after the change
  localparam logic [PPN_W-1:0] FRAME_FIXED = PPN_W'('h003);  // leaf of page 1
  localparam logic [9:0] LEAF_FLAGS = 10'h0CF;  // D, A, X, W, R and V
  localparam logic [9:0] TABLE_FLAGS = 10'h001;

  logic start_r = 1'b1;

  always @(posedge i_clk) start_r <= 1'b0;

  // DRIVEN INPUTS
  // Inputs that a task leaves idle are tied here rather than assumed low,
  // so that their logic drops out of the model.
  logic [NUM_PORTS-1:0] lookup_valid;
  logic                 fence_valid;
  logic                 change;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_send
    assign lookup_valid[port] = i_lookup_valid[port] && (FETCH_PORTS || port % 2 == 0);
  end

  assign fence_valid = i_fence_valid && FENCES;
  assign change      = i_change && FENCES;

  // PAGE TABLE
  // One Sv39 table chain. Page 0's leaf is watched and may change once,
  // page 1's leaf is fixed, and every other word reads as zero.
  logic changed_r;

  function automatic logic [63:0] pte(logic [PPN_W-1:0] ppn, logic [9:0] flags);
    return {10'd0, ppn, flags};
  endfunction

  function automatic logic [63:0] memory(logic [PA_W-1:0] addr, logic changed);
    if (addr == {ROOT, 12'd0}) return pte(TABLE_1, TABLE_FLAGS);
    if (addr == {TABLE_1, 12'd0}) return pte(TABLE_0, TABLE_FLAGS);
    if (addr == {TABLE_0, 12'd0}) return pte(changed ? FRAME_NEW : FRAME_OLD, LEAF_FLAGS);
    if (addr == {TABLE_0, 12'd8}) return pte(FRAME_FIXED, LEAF_FLAGS);
    return 64'd0;
  endfunction

  // DUT
  logic        [ NUM_PORTS-1:0] lookup_ready;
  lookup_req_t [ NUM_PORTS-1:0] lookup;
  logic        [ NUM_PORTS-1:0] answer_valid;
  lookup_rsp_t [ NUM_PORTS-1:0] answer;
  logic        [ NUM_CORES-1:0] fence_done;
  fence_t      [ NUM_CORES-1:0] fence;
  xc_req_t                      xc_req;
  xc_ack_t                      xc_ack;
  logic                         xc_req_valid;
  logic                         xc_ack_valid;
  logic                         axi_arvalid;
  logic                         axi_arready;
  logic        [  AXI_ID_W-1:0] axi_arid;
  logic        [AXI_ADDR_W-1:0] axi_araddr;
  logic        [           7:0] axi_arlen;
  logic        [           2:0] axi_arsize;
  logic        [           1:0] axi_arburst;
  logic        [           3:0] axi_arcache;
  logic        [           2:0] axi_arprot;
  logic                         axi_rvalid;
  logic                         axi_rready;
  logic        [  AXI_ID_W-1:0] axi_rid;
  logic        [AXI_DATA_W-1:0] axi_rdata;
  logic                         axi_rlast;

  hs_tlb #(
      .NUM_CORES      (NUM_CORES),
      .NUM_BANKS      (NUM_BANKS),
      .NUM_WALKERS    (NUM_WALKERS),
      .L1D_ENTRIES    (L1_ENTRIES),
      .L1I_ENTRIES    (L1_ENTRIES),
      .L1_MSHRS       (MSHRS),
      .L2_SETS        (L2_SETS),
      .L2_WAYS        (L2_WAYS),
      .L2_SUPERPAGES  (L2_SUPERPAGES),
      .BANK_MISS_DEPTH(BANK_MISS_DEPTH),
      .TRACKER_ENTRIES(TRACKER_ENTRIES),
      .PENDING_DEPTH  (PENDING_DEPTH),
      .PWC_ENTRIES    (PWC_ENTRIES),
      .GTLB_ENTRIES   (GTLB_ENTRIES)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lookup_valid(lookup_valid),
      .o_lookup_ready(lookup_ready),
      .i_lookup      (lookup),
      .o_answer_valid(answer_valid),
      .o_answer      (answer),
      .i_fence_valid ({1'b0, fence_valid}),
      .i_fence       (fence),
      .o_fence_done  (fence_done),
      .i_xc_enable   (1'b0),
      .o_xc_req_valid(xc_req_valid),
      .o_xc_req      (xc_req),
      .i_xc_ack_valid(1'b0),
      .i_xc_ack      ('0),
      .i_xc_req_valid(1'b0),
      .i_xc_req      ('0),
      .o_xc_ack_valid(xc_ack_valid),
      .o_xc_ack      (xc_ack),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (axi_arready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arcache (axi_arcache),
      .o_axi_arprot  (axi_arprot),
      .i_axi_rvalid  (axi_rvalid),
      .o_axi_rready  (axi_rready),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (2'd0),
      .i_axi_rlast   (axi_rlast)
  );

  // RESET AT THE START
  always_comb begin
    if (start_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // LOOKUPS
  // One Sv39 context with ASID 0 in S mode, loads on data ports and fetches
  // on instruction ports. A lookup is held until taken. It carries the
  // lowest tag that has no answer outstanding, because the block only hands
  // tags back, so which free tag is used does not matter.
  logic [NUM_PORTS-1:0][ TAG_BITS-1:0] lookup_tag;
  logic [NUM_PORTS-1:0]                tag_free;
  logic [NUM_PORTS-1:0]                hold_q;
  logic [NUM_PORTS-1:0]                page_q;
  logic [NUM_PORTS-1:0][ TAG_BITS-1:0] tag_q;
  logic [NUM_PORTS-1:0][     TAGS-1:0] outstanding_r;
  logic [NUM_PORTS-1:0][     TAGS-1:0] outstanding_page_r;
  logic [NUM_PORTS-1:0][     TAGS-1:0] after_done_r;  // accepted after the fence was done

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      lookup_tag[port] = '0;
      tag_free[port]   = 1'b0;
      for (int tag = TAGS - 1; tag >= 0; tag--) begin
        if (!outstanding_r[port][tag]) begin
          lookup_tag[port] = TAG_BITS'(tag);
          tag_free[port]   = 1'b1;
        end
      end
      if (hold_q[port]) lookup_tag[port] = tag_q[port];

      lookup[port]             = '0;
      lookup[port].tag         = TAG_W'(lookup_tag[port]);
      lookup[port].vaddr       = 64'(i_lookup_page[port]) << PAGE_OFFSET_W;
      lookup[port].access      = (port % 2 == 1) ? ACCESS_FETCH : ACCESS_LOAD;
      lookup[port].priv_s      = 1'b1;
      lookup[port].ctx.s1_mode = MODE_SV39;
      lookup[port].ctx.s1_root = ROOT;
      if (hold_q[port]) assume (lookup_valid[port] && i_lookup_page[port] == page_q[port]);
      if (lookup_valid[port] && !hold_q[port]) assume (tag_free[port]);
    end
  end

  always @(posedge i_clk) begin
    hold_q <= i_rst_n ? (lookup_valid & ~lookup_ready) : '0;
    page_q <= i_lookup_page;
    tag_q  <= lookup_tag;
  end

  // FENCE AND PAGE CHANGE
  // The watched leaf changes at most once. Core 0 raises one SFENCE.VMA
  // without operands, after the change, and holds it until done.
  logic fence_seen_r;
  logic done_r;

  always_comb begin
    fence         = '0;
    fence[0].kind = FENCE_SFENCE_VMA;
    if (change) assume (!changed_r);
    if (fence_valid) assume (changed_r && !done_r);
    if (fence_seen_r && !done_r) assume (fence_valid);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      changed_r    <= 1'b0;
      fence_seen_r <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      if (change) changed_r <= 1'b1;
      if (fence_valid) fence_seen_r <= 1'b1;
      if (fence_done[0]) done_r <= 1'b1;
    end
  end

  // MEMORY
  // One read at a time. The address is taken whenever no read is open, and
  // the beats follow on the next cycles, so a read ends within nine cycles
  // of its address.
  logic                read_open_r;
  logic [AXI_ID_W-1:0] read_id_r;
  logic [    PA_W-1:0] read_addr_r;
  logic [         3:0] read_left_r;
  logic                read_fire;

  assign axi_arready = !read_open_r;
  assign read_fire   = axi_arvalid && axi_arready;
  assign axi_rvalid = read_open_r;
  assign axi_rid    = read_id_r;
  assign axi_rdata  = memory(read_addr_r, changed_r);
  assign axi_rlast  = read_left_r == 4'd0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_open_r <= 1'b0;
    end else if (read_fire) begin
      read_open_r <= 1'b1;
      read_id_r   <= axi_arid;
      read_addr_r <= axi_araddr;
      read_left_r <= axi_arlen[3:0];
    end else if (read_open_r && axi_rready) begin
      read_addr_r <= read_addr_r + PA_W'(8);
      read_left_r <= read_left_r - 1'b1;
      if (read_left_r == 4'd0) read_open_r <= 1'b0;
    end
  end

  // ANSWER BOOKKEEPING
  always @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (!i_rst_n) begin
          outstanding_r[port][tag] <= 1'b0;
        end else if (lookup_valid[port] && lookup_ready[port] && 32'(lookup_tag[port]) == tag) begin
          outstanding_r[port][tag]      <= 1'b1;
          outstanding_page_r[port][tag] <= i_lookup_page[port];
          after_done_r[port][tag]       <= done_r;
        end else if (answer_valid[port] && 32'(answer[port].tag) == tag) begin
          outstanding_r[port][tag] <= 1'b0;
        end
      end
    end
  end

  logic [NUM_PORTS-1:0] answer_known;
  logic [NUM_PORTS-1:0] answer_page;
  logic [NUM_PORTS-1:0] answer_late;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      answer_known[port] = 32'(answer[port].tag) < TAGS
          && outstanding_r[port][answer[port].tag[TAG_BITS-1:0]];
      answer_page[port] = outstanding_page_r[port][answer[port].tag[TAG_BITS-1:0]];
      answer_late[port] = after_done_r[port][answer[port].tag[TAG_BITS-1:0]];
    end
  end

  // ANSWER CHECKS
`ifdef TLB_ANSWER
  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (answer_valid[port]) begin
          assert (answer_known[port]);
          assert (answer[port].fault == FAULT_NONE && answer[port].gpa == '0 && !answer[port].implicit);
          if (answer_page[port]) assert (answer[port].ppn == FRAME_FIXED);
          else assert (answer[port].ppn == FRAME_OLD || answer[port].ppn == FRAME_NEW);
        end
      end
    end
  end
`endif

  // STALE CHECK
`ifdef TLB_STALE
  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (answer_valid[port] && answer_known[port] && !answer_page[port] && answer_late[port]) begin
          assert (answer[port].ppn != FRAME_OLD);
        end
      end
    end
  end
`endif

  // ANSWER BOUND
`ifdef TLB_BOUND
  logic [NUM_PORTS-1:0][TAGS-1:0][AGE_W-1:0] age_r;

  always @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (!i_rst_n || (lookup_valid[port] && lookup_ready[port] && 32'(lookup_tag[port]) == tag)) begin
          age_r[port][tag] <= '0;
        end else if (outstanding_r[port][tag] && age_r[port][tag] != '1) begin
          age_r[port][tag] <= age_r[port][tag] + 1'b1;
        end
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int tag = 0; tag < TAGS; tag++) begin
          if (outstanding_r[port][tag]) assert (age_r[port][tag] <= AGE_W'(ANSWER_BOUND));
        end
      end
    end
  end
`endif

  // GRANT BOUND
`ifdef TLB_GRANT
  logic [NUM_PORTS-1:0][MSHRS-1:0]            waiting_r;
  logic [NUM_PORTS-1:0][MSHRS-1:0][AGE_W-1:0] wait_r;
  logic [NUM_PORTS-1:0][MSHRS-1:0]            granted;

  always_comb begin
    granted = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (u_dut.bank_lookup_valid[bank]) begin
        granted[u_dut.bank_lookup[bank].port][u_dut.bank_lookup[bank].miss.mshr] = 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (!i_rst_n) begin
          waiting_r[port][mshr] <= 1'b0;
        end else if (u_dut.miss_valid[port] && 32'(u_dut.miss[port].mshr) == mshr) begin
          waiting_r[port][mshr] <= 1'b1;
          wait_r[port][mshr]    <= '0;
        end else if (granted[port][mshr]) begin
          waiting_r[port][mshr] <= 1'b0;
        end else if (wait_r[port][mshr] != '1) begin
          wait_r[port][mshr] <= wait_r[port][mshr] + 1'b1;
        end
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int mshr = 0; mshr < MSHRS; mshr++) begin
          if (u_dut.miss_valid[port] && 32'(u_dut.miss[port].mshr) == mshr) assert (!waiting_r[port][mshr]);
          if (waiting_r[port][mshr]) assert (wait_r[port][mshr] < AGE_W'(GRANT_BOUND));
        end
      end
    end
  end
`endif

  // LATE ANSWER SEARCH
  // The opposite of what the stale task needs to see, so a failure here is
  // the first trace that answers a lookup accepted after the fence's done.
`ifdef TLB_LATE
  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (!(answer_valid[port] && answer_known[port] && !answer_page[port] && answer_late[port]));
      end
    end
  end
`endif

  // COVER
  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      c_answer : cover (|answer_valid);
      c_done : cover (done_r);
      c_late_new : cover (answer_valid[0] && answer_known[0] && !answer_page[0] && answer_late[0]);
    end
  end

endmodule
