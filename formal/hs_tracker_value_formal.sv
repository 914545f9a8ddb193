// Formal harness of the miss tracker's answer value against walks that return the page table's translation.
module hs_tracker_value_formal
  import hs_pkg::*;
#(
    parameter  int unsigned NUM_BANKS     = 2,
    parameter  int unsigned ENTRIES       = 2,
    parameter  int unsigned PENDING_DEPTH = 2,
    parameter  int unsigned NUM_PORTS     = 4,
    parameter  bit          BROADCASTS    = 1'b0,
    localparam int unsigned BANK_W        = $clog2(NUM_BANKS),
    localparam int unsigned PAGE_W        = BANK_W + 1,  // two pages per bank
    localparam int unsigned PORT_SEL_W    = $clog2(NUM_PORTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    input logic [NUM_BANKS-1:0]                 i_miss_valid,
    input logic [NUM_BANKS-1:0][PORT_SEL_W-1:0] i_miss_port,
    input logic [NUM_BANKS-1:0]                 i_miss_page,
    input logic                                 i_walk_req_ready,
    input logic                                 i_walk_done_valid,
    input logic [TRACKER_W-1:0]                 i_walk_done_entry,
    input logic                                 i_walk_ans_ready,
    input logic                                 i_report_dropped,
    input logic                                 i_inv_valid,
    input logic [EPOCH_W-1:0]                   i_inv_epoch,
    input fence_e                               i_inv_kind,
    input logic                                 i_inv_has_addr,
    input logic [PAGE_W-1:0]                    i_inv_page
);

  localparam int unsigned REPORT_DELAY = 3;
  localparam logic [PPN_W-1:0] FRAME_BASE = PPN_W'('h40);

  // PAGE TABLE
  // The last page faults and the others map to frames 0x40 and up.
  function automatic walk_result_t translation(logic [VPN_W-1:0] vpn);
    walk_result_t result;
    result = '0;
    if (vpn == VPN_W'((1 << PAGE_W) - 1)) begin
      result.fault = FAULT_PAGE;
    end else begin
      result.xlate.ppn     = FRAME_BASE + PPN_W'(vpn);
      result.xlate.s1_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
      result.xlate.g_perm  = '1;
    end
    return result;
  endfunction

  logic start_r = 1'b1;
  logic past_rst_n_r = 1'b0;

  always @(posedge i_clk) begin
    start_r      <= 1'b0;
    past_rst_n_r <= i_rst_n;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // BROADCASTS
  // Any kind, in any cycle, with or without one of the four pages, when the
  // task has them. A covered answer is walked again, as a dropped fill is.
  inv_t inv;
  logic inv_valid;

  assign inv_valid = i_inv_valid && BROADCASTS;

  always_comb begin
    inv                = '0;
    inv.epoch          = i_inv_epoch;
    inv.fence.kind     = i_inv_kind;
    inv.fence.has_addr = i_inv_has_addr;
    inv.fence.addr     = 64'(i_inv_page) << PAGE_OFFSET_W;
  end

  // DUT
  `include "hs_miss_tracker_dut.svh"

  assign dut_rst_n = i_rst_n;

  // BANK MISSES
  // One context and one MSHR per port. A bank holds its miss until taken,
  // and a port has at most one miss in the tracker, so the tracker never
  // holds more misses than its entries and pending slots.
  logic [NUM_BANKS-1:0] hold_q;
  bank_req_t [NUM_BANKS-1:0] miss_q;
  logic [NUM_PORTS-1:0] busy_r;  // the port's miss is offered or held
  logic [NUM_BANKS-1:0] offer_new;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      miss[bank]                      = '0;
      miss[bank].port                 = PORT_W'(i_miss_port[bank]);
      miss[bank].miss.vpn[PAGE_W-1:0] = {i_miss_page[bank], BANK_W'(bank)};
      offer_new[bank]                 = i_miss_valid[bank] && !(past_rst_n_r && hold_q[bank]);
      if (i_rst_n && past_rst_n_r && hold_q[bank]) assume (i_miss_valid[bank] && miss[bank] == miss_q[bank]);
      if (offer_new[bank]) assume (!busy_r[i_miss_port[bank]]);
    end
    if (offer_new[0] && offer_new[1]) assume (i_miss_port[0] != i_miss_port[1]);
  end

  always @(posedge i_clk) begin
    hold_q <= i_miss_valid & ~miss_ready;
    miss_q <= miss;
  end

  // WALKER POOL
  // A walk ends once, for an entry that was sent to walk, with the page
  // table's translation of the requested page.
  logic [ENTRIES-1:0]            walking_r;
  logic [ENTRIES-1:0][VPN_W-1:0] walk_vpn_r;

  always_comb begin
    walk_done        = '0;
    walk_done.entry  = i_walk_done_entry;
    walk_done.result = translation(walk_vpn_r[i_walk_done_entry[0+:$clog2(ENTRIES)]]);
    if (i_walk_done_valid) assume (32'(i_walk_done_entry) < ENTRIES && walking_r[i_walk_done_entry] && i_rst_n);
  end

  always @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!i_rst_n) begin
        walking_r[entry] <= 1'b0;
      end else if (walk_req_valid && i_walk_req_ready && walk_req.entry == TRACKER_W'(entry)) begin
        walking_r[entry]  <= 1'b1;
        walk_vpn_r[entry] <= walk_req.vpn;
      end else if (i_walk_done_valid && i_walk_done_entry == TRACKER_W'(entry)) begin
        walking_r[entry] <= 1'b0;
      end
    end
  end

  // SCHEDULER AND BANKS
  // The scheduler takes an answer when it likes, and the bank reports the
  // fill three cycles after the take, dropped or written. A port is free
  // again when a written fill names it.
  logic                                   take;
  logic [REPORT_DELAY-1:0]                report_pipe_r;
  logic [REPORT_DELAY-1:0][TRACKER_W-1:0] report_entry_r;
  logic [REPORT_DELAY-1:0][BANK_W-1:0]    report_bank_r;
  logic [REPORT_DELAY-1:0][NUM_PORTS-1:0] report_ports_r;
  logic                                   report_now;

  assign take       = walk_ans_valid && i_walk_ans_ready;
  assign report_now = report_pipe_r[REPORT_DELAY-1] && i_rst_n;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_pipe_r <= '0;
    end else begin
      report_pipe_r <= {report_pipe_r[REPORT_DELAY-2:0], take};
    end
    report_entry_r <= {report_entry_r[REPORT_DELAY-2:0], walk_ans.entry};
    report_bank_r  <= {report_bank_r[REPORT_DELAY-2:0], walk_ans.tag.vpn[BANK_W-1:0]};
    report_ports_r <= {report_ports_r[REPORT_DELAY-2:0], walk_ans.waiters.valid[NUM_PORTS-1:0]};
  end

  always_comb begin
    report       = '0;
    report_valid = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      report[bank].entry   = report_entry_r[REPORT_DELAY-1];
      report[bank].dropped = i_report_dropped;
      report_valid[bank]   = report_now && report_bank_r[REPORT_DELAY-1] == BANK_W'(bank);
    end
  end

  always @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n) begin
        busy_r[port] <= 1'b0;
      end else begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (offer_new[bank] && 32'(i_miss_port[bank]) == port) busy_r[port] <= 1'b1;
        end
        if (report_now && !i_report_dropped && report_ports_r[REPORT_DELAY-1][port]) busy_r[port] <= 1'b0;
      end
    end
  end

  // PROPERTIES
  // An answer carries the walk's result for its own page.
  always @(posedge i_clk) begin
    if (i_rst_n && past_rst_n_r) begin
      if (walk_ans_valid) a_answer_value : assert (walk_ans.result == translation(walk_ans.tag.vpn));
    end
  end

  // INVARIANTS
  // Every stored result is the translation of its entry's key, a walk runs
  // for its entry's key, and the answer registers hold one entry's tag and
  // result. With these the answer property is inductive.
  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  always @(posedge i_clk) begin
    if (i_rst_n && past_rst_n_r) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        assert ((u_dut.state_r[entry] == 3'd3) == walking_r[entry]);
        if (walking_r[entry]) assert (walk_vpn_r[entry] == u_dut.key_r[entry].vpn);
        if (u_dut.state_r[entry] >= 3'd4) begin
          assert (u_dut.u_results.g_flops.mem_r[entry] == translation(u_dut.key_r[entry].vpn));
        end
        assert ((u_dut.state_r[entry] == 3'd2) == (u_dut.walk_req_valid_r && u_dut.walk_req_entry_r == TRACKER_W'(entry)));
        assert ((u_dut.state_r[entry] == 3'd5) == (u_dut.answer_valid_r && u_dut.answer_entry_r == TRACKER_W'(entry)));
        if (u_dut.state_r[entry] == 3'd2) assert (u_dut.u_walk_pick.o_key == u_dut.key_r[entry]);
      end
      assert ((u_dut.walk_pick_r & ~u_dut.queued) == '0 && (u_dut.walk_pick_r & (u_dut.walk_pick_r - 1'b1)) == '0);
      assert ((u_dut.free_pick_r & ~u_dut.free) == '0 && (u_dut.free_pick_r & (u_dut.free_pick_r - 1'b1)) == '0);
      assert ((u_dut.answer_pick & ~u_dut.done) == '0);
      if (u_dut.answer_valid_r) begin
        assert (32'(u_dut.answer_entry_r) < ENTRIES && u_dut.state_r[u_dut.answer_entry_r[INDEX_W-1:0]] == 3'd5);
        assert (u_dut.answer_tag_r.vpn == u_dut.key_r[u_dut.answer_entry_r[INDEX_W-1:0]].vpn);
        assert (u_dut.result_read.result == translation(u_dut.answer_tag_r.vpn));
      end
    end
  end

  // COVER
  logic [2:0] since_take_r;  // cycles since the last answer was taken, saturating

  always @(posedge i_clk) begin
    if (!i_rst_n || take) since_take_r <= '0;
    else if (since_take_r != '1) since_take_r <= since_take_r + 1'b1;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && past_rst_n_r) begin
      c_answer : cover (take && walk_ans.result.fault == FAULT_NONE);
      c_fault : cover (take && walk_ans.result.fault == FAULT_PAGE);
      c_answer_soon : cover (walk_ans_valid && since_take_r == '0 && $past(take));
    end
  end

endmodule
