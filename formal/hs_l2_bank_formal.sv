// Formal harness of one L2 bank between a scheduler and a tracker that keep their contracts.
module hs_l2_bank_formal
  import hs_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 4,
    parameter  int unsigned NUM_BANKS  = 2,
    parameter  int unsigned SETS       = 2,
    parameter  int unsigned WAYS       = 2,
    parameter  int unsigned SUPERPAGES = 2,
    parameter  int unsigned MISS_DEPTH = 2,
    parameter  bit          BOUNDED    = 1'b0,  // the tracker takes every miss at once, no broadcast
    parameter  int unsigned BANK_BOUND = 8,
    parameter  int unsigned CLOSED_RUN = 3,
    parameter  bit          SLOTS      = 1'b0,  // the tracker takes a waiting miss within TAKE_WAIT cycles
    parameter  int unsigned TAKE_WAIT  = NUM_BANKS,
    localparam int unsigned PAGE_BITS  = 2,
    localparam int unsigned PORT_BITS  = $clog2(NUM_PORTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    input logic                 i_lookup,
    input logic [PORT_BITS-1:0] i_lookup_port,
    input logic [PAGE_BITS-1:0] i_lookup_page,
    input logic                 i_refetch,
    input logic                 i_fill,
    input logic [PAGE_BITS-1:0] i_fill_page,
    input logic [NUM_PORTS-1:0] i_fill_waiters,
    input logic                 i_fill_entry,
    input logic                 i_fill_old_epoch,
    input logic [          2:0] i_fill_age,
    input logic                 i_miss_ready,
    input logic                 i_inv_valid,
    input logic                 i_inv_has_addr,
    input logic [PAGE_BITS-1:0] i_inv_page
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned AGE_W = $clog2(BANK_BOUND + 2);
  localparam int unsigned PAGES = 1 << PAGE_BITS;
  localparam logic [PPN_W-1:0] FRAME_BASE = PPN_W'('h40);

  typedef enum logic [1:0] {
    PORT_IDLE,
    PORT_AT_BANK,     // lookup at the bank, not yet answered or queued
    PORT_AT_TRACKER,  // miss taken by the tracker
    PORT_FILLING      // named by a fill on its way through the bank
  } port_state_e;

  // PAGE TABLE
  // The last page faults, the others map to frames 0x40 and up.
  function automatic walk_result_t translation(logic [PAGE_BITS-1:0] page);
    walk_result_t result;
    result = '0;
    if (32'(page) == PAGES - 1) begin
      result.fault = FAULT_PAGE;
    end else begin
      result.xlate.ppn     = FRAME_BASE + PPN_W'(page);
      result.xlate.s1_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
      result.xlate.g_perm  = '1;
    end
    return result;
  endfunction

  function automatic logic [VPN_W-1:0] page_vpn(logic [PAGE_BITS-1:0] page);
    return VPN_W'({page, BANK_W'(0)});
  endfunction

  logic start_r = 1'b1;

  always @(posedge i_clk) start_r <= 1'b0;

  always_comb begin
    if (start_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // DUT
  logic         slot_open;
  logic         lookup_valid;
  bank_req_t    lookup;
  logic         fill_valid;
  walk_ans_t    fill;
  logic         rsp_valid;
  bank_rsp_t    rsp;
  logic         miss_valid;
  bank_req_t    miss;
  logic         report_valid;
  fill_report_t report;
  inv_t         inv;
  logic         inv_ack;
  logic         miss_ready;

  assign miss_ready = i_miss_ready || BOUNDED;

  hs_l2_bank #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_INDEX(0),
      .SETS      (SETS),
      .WAYS      (WAYS),
      .SUPERPAGES(SUPERPAGES),
      .MISS_DEPTH(MISS_DEPTH)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_slot_open        (slot_open),
      .o_slot_open_next   (),
      .i_lookup_valid     (lookup_valid),
      .i_lookup           (lookup),
      .i_fill_valid       (fill_valid),
      .i_fill             (fill),
      .o_rsp_valid        (rsp_valid),
      .o_rsp              (rsp),
      .o_miss_valid       (miss_valid),
      .i_miss_ready       (miss_ready),
      .o_miss             (miss),
      .o_fill_report_valid(report_valid),
      .o_fill_report      (report),
      .i_inv_valid        (i_inv_valid),
      .i_inv              (inv),
      .o_inv_ack          (inv_ack)
  );

  // SCHEDULER
  // A lookup or a fill only in the cycle after the slot was open, and nothing
  // in the cycle after a fill without fault. A port has at most one miss
  // beyond its L1 (one MSHR), so a lookup comes only from an idle port. A
  // fill names waiters that the tracker holds for its page and carries the
  // page's translation, with the current epoch or the one before, and any age.
  port_state_e [NUM_PORTS-1:0]                state_r;
  logic        [NUM_PORTS-1:0][PAGE_BITS-1:0] page_r;
  logic        [NUM_PORTS-1:0]                refetch_r;
  logic        [NUM_PORTS-1:0][    AGE_W-1:0] age_r;
  logic                                       slot_q;
  logic                                       write_q;
  logic        [  EPOCH_W-1:0]                epoch_r;
  logic                                       ack_owed_r;
  logic        [NUM_PORTS-1:0]                eligible;

  always_comb begin
    lookup                  = '0;
    lookup.port             = PORT_W'(i_lookup_port);
    lookup.miss.vpn         = page_vpn(i_lookup_page);
    lookup.miss.refetch     = i_refetch;
    lookup.miss.ctx.s1_mode = MODE_SV39;
    lookup.miss.ctx.s1_root = PPN_W'('h100);

    for (int port = 0; port < NUM_PORTS; port++) begin
      eligible[port] = state_r[port] == PORT_AT_TRACKER && page_r[port] == i_fill_page;
    end

    fill                 = '0;
    fill.entry           = TRACKER_W'(i_fill_entry);
    fill.epoch           = i_fill_old_epoch ? epoch_r - 1'b1 : epoch_r;
    fill.age             = i_fill_age;
    fill.tag             = ctx_tag(lookup.miss.ctx, page_vpn(i_fill_page));
    fill.bank            = hs_pkg::NUM_BANKS'(1) << (fill.tag.vpn % NUM_BANKS);
    fill.waiters.valid   = MAX_PORTS'(i_fill_waiters);
    fill.result          = translation(i_fill_page);

    lookup_valid = i_lookup && slot_q && !write_q;
    fill_valid   = i_fill && slot_q && !write_q && !i_lookup;
    if (lookup_valid) assume (state_r[i_lookup_port] == PORT_IDLE);
    if (fill_valid) assume (i_fill_waiters != '0 && (i_fill_waiters & ~eligible) == '0);
  end

  always @(posedge i_clk) begin
    slot_q  <= i_rst_n && slot_open;
    write_q <= i_rst_n && fill_valid && fill.result.fault == FAULT_NONE;
  end

  // BROADCASTS
  // Each waits for the acknowledge of the one before and takes the next epoch.
  always_comb begin
    inv                = '0;
    inv.epoch          = epoch_r + 1'b1;
    inv.fence.kind     = FENCE_SFENCE_VMA;
    inv.fence.has_addr = i_inv_has_addr;
    inv.fence.addr     = 64'(page_vpn(i_inv_page)) << PAGE_OFFSET_W;
    if (BOUNDED || ack_owed_r) assume (!i_inv_valid);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r    <= '0;
      ack_owed_r <= 1'b0;
    end else if (i_inv_valid) begin
      epoch_r    <= epoch_r + 1'b1;
      ack_owed_r <= 1'b1;
    end else if (inv_ack) begin
      ack_owed_r <= 1'b0;
    end
  end

  // FILLS IN FLIGHT
  // A fill at the input in cycle N is reported in cycle N+2.
  logic [1:0]                fill_q;
  logic [1:0]                fill_entry_q;
  logic [1:0][NUM_PORTS-1:0] fill_waiters_q;
  walk_result_t [1:0]        fill_result_q;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_q <= '0;
    end else begin
      fill_q <= {fill_q[0], fill_valid};
    end
    fill_entry_q   <= {fill_entry_q[0], i_fill_entry};
    fill_waiters_q <= {fill_waiters_q[0], i_fill_waiters};
    fill_result_q  <= {fill_result_q[0], fill.result};
  end

  // PORT STATES
  logic miss_take;

  assign miss_take = miss_valid && miss_ready;

  always @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n) begin
        state_r[port] <= PORT_IDLE;
      end else begin
        if (age_r[port] != '1) age_r[port] <= age_r[port] + 1'b1;
        case (state_r[port])
          PORT_IDLE: begin
            if (lookup_valid && 32'(i_lookup_port) == port) begin
              state_r[port]   <= PORT_AT_BANK;
              page_r[port]    <= i_lookup_page;
              refetch_r[port] <= i_refetch;
              age_r[port]     <= '0;
            end
          end
          PORT_AT_BANK: begin
            if (rsp_valid && rsp.waiters.valid[port]) state_r[port] <= PORT_IDLE;
            if (miss_take && 32'(miss.port) == port) state_r[port] <= PORT_AT_TRACKER;
          end
          PORT_AT_TRACKER: begin
            if (fill_valid && i_fill_waiters[port]) state_r[port] <= PORT_FILLING;
          end
          PORT_FILLING: begin
            if (report_valid && fill_waiters_q[1][port]) state_r[port] <= report.dropped ? PORT_AT_TRACKER : PORT_IDLE;
          end
          default: ;
        endcase
      end
    end
  end

  // PAST VALUES
  // The covers start SETTLE cycles after reset
  localparam int unsigned SETTLE = 4 * SETS + 4;

  logic                                 miss_valid_q;
  logic                                 miss_hold_q;
  bank_req_t                            miss_payload_q;
  logic [$clog2(SETTLE + 1)-1:0]        settle_r;
  logic [                      3:0]     closed_r;  // cycles in a row with the slot closed
  logic [                      2:0]     miss_wait_r;  // cycles a miss has waited for the tracker

  always @(posedge i_clk) begin
    miss_valid_q   <= miss_valid;
    miss_hold_q    <= i_rst_n && miss_valid && !miss_ready;
    miss_payload_q <= miss;
    if (!i_rst_n) settle_r <= '0;
    else if (32'(settle_r) != SETTLE) settle_r <= settle_r + 1'b1;
    if (!i_rst_n || slot_open) closed_r <= '0;
    else if (closed_r != '1) closed_r <= closed_r + 1'b1;
    if (!i_rst_n || !miss_valid || miss_ready) miss_wait_r <= '0;
    else if (miss_wait_r != '1) miss_wait_r <= miss_wait_r + 1'b1;
  end

  // TRACKER INTAKE
  // The tracker takes from the banks in turn while its intake is open, so
  // with an open intake a waiting miss is taken within NUM_BANKS cycles.
  always_comb begin
    if (SLOTS && i_rst_n && 32'(miss_wait_r) >= TAKE_WAIT - 1 && miss_valid) assume (miss_ready);
  end

  // PROPERTIES
  // A hit answers exactly the port that looked up, once, with the frame of
  // its page. A fill is reported once, two cycles after it, with its entry,
  // and it is answered in the report's cycle to exactly its waiters with its
  // own result unless dropped. A miss leaves for the tracker once, with the
  // port, page and refetch bit it came with. A refetch never hits.
  walk_result_t      hit_expected;
  logic [PORT_W-1:0] rsp_port;

  always_comb begin
    rsp_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (rsp.waiters.valid[port]) rsp_port = PORT_W'(port);
    end
    hit_expected = translation(page_r[rsp_port[PORT_BITS-1:0]]);
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      a_report_once : assert (report_valid == fill_q[1]);
      if (report_valid) begin
        a_report_entry : assert (32'(report.entry) == 32'(fill_entry_q[1]));
        a_fill_answer : assert (rsp_valid == !report.dropped);
      end
      if (rsp_valid && fill_q[1]) begin
        a_fill_waiters : assert (rsp.from_walk && rsp.waiters.valid == MAX_PORTS'(fill_waiters_q[1]));
        a_fill_value : assert (rsp.result == fill_result_q[1]);
      end
      if (rsp_valid && !fill_q[1]) begin
        a_hit_one : assert (!rsp.from_walk && rsp.waiters.valid == MAX_PORTS'(1) << rsp_port);
        a_hit_port : assert (32'(rsp_port) < NUM_PORTS && state_r[rsp_port[PORT_BITS-1:0]] == PORT_AT_BANK);
        a_hit_refetch : assert (!refetch_r[rsp_port[PORT_BITS-1:0]]);
        a_hit_mshr : assert (rsp.waiters.mshr[rsp_port] == '0);
        a_hit_value : assert (hit_expected.fault == FAULT_NONE && rsp.result.fault == FAULT_NONE
            && rsp.result.xlate.ppn == hit_expected.xlate.ppn
            && rsp.result.xlate.s1_perm == hit_expected.xlate.s1_perm
            && rsp.result.xlate.level == LEVEL_4K && rsp.result.gpa == '0 && !rsp.result.implicit);
      end
      if (miss_hold_q) a_miss_hold : assert (miss_valid && miss == miss_payload_q);
      // a bank whose misses are taken at once is closed for at most
      // CLOSED_RUN cycles in a row
      if (BOUNDED || SLOTS) a_closed_run : assert (closed_r <= 4'(CLOSED_RUN));
      if (miss_valid) begin
        a_miss_port : assert (32'(miss.port) < NUM_PORTS && state_r[miss.port[PORT_BITS-1:0]] == PORT_AT_BANK);
        a_miss_page : assert (miss.miss.vpn == page_vpn(page_r[miss.port[PORT_BITS-1:0]])
            && miss.miss.refetch == refetch_r[miss.port[PORT_BITS-1:0]] && miss.miss.mshr == '0);
      end
      if (BOUNDED) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (state_r[port] == PORT_AT_BANK) assert (age_r[port] <= AGE_W'(BANK_BOUND));
        end
      end
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      c_hit : cover (rsp_valid && !rsp.from_walk);
      c_fill_kept : cover (report_valid && !report.dropped);
      c_fill_dropped : cover (report_valid && report.dropped);
      c_miss : cover (miss_take);
      c_closed_twice : cover (32'(settle_r) == SETTLE && closed_r == 4'd2 && !ack_owed_r && !miss_valid);
    end
  end

endmodule
