// Unit answer contracts as concurrent assertions, bound into every instance of the top-level testbench.

// L1 TLB
module tb_l1_contract_props
  import hs_pkg::*;
#(
    parameter int unsigned MSHRS   = L1_MSHRS,
    parameter int unsigned CREDITS = PORT_QUEUE_DEPTH
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_lookup_valid,
    input logic        o_lookup_ready,
    input lookup_req_t i_lookup,
    input logic        o_answer_valid,
    input lookup_rsp_t o_answer,
    input logic        o_miss_valid,
    input miss_req_t   o_miss,
    input logic        i_miss_credit,
    input logic        i_fill_valid,
    input l1_fill_t    i_fill
);

  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);

  logic [    TAGS-1:0] outstanding_r;
  logic [   MSHRS-1:0] out_r;  // the MSHR's miss is out, its fill not yet seen
  logic [CREDIT_W-1:0] credits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      out_r         <= '0;
      credits_r     <= CREDIT_W'(CREDITS);
    end else begin
      if (o_answer_valid) outstanding_r[o_answer.tag] <= 1'b0;
      if (i_lookup_valid && o_lookup_ready) outstanding_r[i_lookup.tag] <= 1'b1;
      if (i_fill_valid) out_r[i_fill.mshr] <= 1'b0;
      if (o_miss_valid) out_r[o_miss.mshr] <= 1'b1;
      credits_r <= credits_r - CREDIT_W'(o_miss_valid) + CREDIT_W'(i_miss_credit);
    end
  end

  a_answer_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_answer_valid |-> outstanding_r[o_answer.tag])
  else $error("L1 answer for tag %0d, which has no lookup outstanding", o_answer.tag);

  a_miss_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_miss_valid |-> credits_r != '0)
  else $error("L1 miss sent without a credit");

  a_miss_mshr_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_miss_valid |-> 32'(o_miss.mshr) < MSHRS && !out_r[o_miss.mshr])
  else $error("L1 miss for MSHR %0d, whose miss is still out", o_miss.mshr);

endmodule

// L2 BANK
module tb_l2_bank_contract_props
  import hs_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_lookup_valid,
    input bank_req_t    i_lookup,
    input logic         i_fill_valid,
    input walk_ans_t    i_fill,
    input logic         o_rsp_valid,
    input bank_rsp_t    o_rsp,
    input logic         o_miss_valid,
    input logic         i_miss_ready,
    input bank_req_t    o_miss,
    input logic         o_fill_report_valid,
    input fill_report_t o_fill_report
);

  a_hit_names_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !o_rsp.from_walk |-> $past(i_lookup_valid, 2) && !$past(i_lookup.miss.refetch, 2)
        && o_rsp.waiters.valid == MAX_PORTS'(1) << $past(i_lookup.port, 2)
        && o_rsp.waiters.mshr[$past(i_lookup.port, 2)] == $past(i_lookup.miss.mshr, 2))
  else $error("bank hit answer that names other than the lookup two cycles before");

  a_fill_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid ##2 o_fill_report_valid |-> o_fill_report.entry == $past(i_fill.entry, 2)
        && (o_rsp_valid == !o_fill_report.dropped)
        && (!o_rsp_valid || (o_rsp.from_walk && o_rsp.waiters == $past(i_fill.waiters, 2)
                             && o_rsp.result == $past(i_fill.result, 2))))
  else $error("bank fill answered other than to its own waiters with its own result");

  a_miss_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_miss_valid && !i_miss_ready |=> o_miss_valid && $stable(o_miss))
  else $error("bank miss withdrawn or changed before the tracker took it");

endmodule

// MISS TRACKER
module tb_tracker_contract_props
  import hs_pkg::*;
#(
    parameter int unsigned ENTRIES = TRACKER_ENTRIES
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_walk_done_valid,
    input walk_done_t   i_walk_done,
    input logic         o_walk_ans_valid,
    input walk_ans_t    o_walk_ans
);

  walk_result_t result_r[ENTRIES];

  always_ff @(posedge i_clk) begin
    if (i_walk_done_valid) result_r[i_walk_done.entry] <= i_walk_done.result;
  end

  a_answer_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_ans_valid |-> o_walk_ans.result == result_r[o_walk_ans.entry])
  else $error("walk answer of entry %0d does not carry its walk's result", o_walk_ans.entry);

endmodule

// WALKER POOL
module tb_walker_contract_props
  import hs_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_walk_req_valid,
    input logic       o_walk_req_ready,
    input walk_req_t  i_walk_req,
    input logic       o_walk_done_valid,
    input walk_done_t o_walk_done
);

  localparam int unsigned ENTRIES = 1 << TRACKER_W;

  logic [ENTRIES-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (o_walk_done_valid) busy_r[o_walk_done.entry] <= 1'b0;
      if (i_walk_req_valid && o_walk_req_ready) busy_r[i_walk_req.entry] <= 1'b1;
    end
  end

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_done_valid |-> busy_r[o_walk_done.entry])
  else $error("walk done for entry %0d, which has no walk running", o_walk_done.entry);

endmodule

// BINDS
bind hs_l1_tlb tb_l1_contract_props #(
    .MSHRS  (MSHRS),
    .CREDITS(CREDITS)
) u_contract_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_lookup_valid(i_lookup_valid),
    .o_lookup_ready(o_lookup_ready),
    .i_lookup      (i_lookup),
    .o_answer_valid(o_answer_valid),
    .o_answer      (o_answer),
    .o_miss_valid  (o_miss_valid),
    .o_miss        (o_miss),
    .i_miss_credit (i_miss_credit),
    .i_fill_valid  (i_fill_valid),
    .i_fill        (i_fill)
);

bind hs_l2_bank tb_l2_bank_contract_props u_contract_props (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_lookup_valid     (i_lookup_valid),
    .i_lookup           (i_lookup),
    .i_fill_valid       (i_fill_valid),
    .i_fill             (i_fill),
    .o_rsp_valid        (o_rsp_valid),
    .o_rsp              (o_rsp),
    .o_miss_valid       (o_miss_valid),
    .i_miss_ready       (i_miss_ready),
    .o_miss             (o_miss),
    .o_fill_report_valid(o_fill_report_valid),
    .o_fill_report      (o_fill_report)
);

bind hs_miss_tracker tb_tracker_contract_props #(
    .ENTRIES(ENTRIES)
) u_contract_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_walk_done_valid(i_walk_done_valid),
    .i_walk_done      (i_walk_done),
    .o_walk_ans_valid (o_walk_ans_valid),
    .o_walk_ans       (o_walk_ans)
);

bind hs_walker_pool tb_walker_contract_props u_contract_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_walk_req_valid (i_walk_req_valid),
    .o_walk_req_ready (o_walk_req_ready),
    .i_walk_req       (i_walk_req),
    .o_walk_done_valid(o_walk_done_valid),
    .o_walk_done      (o_walk_done)
);
