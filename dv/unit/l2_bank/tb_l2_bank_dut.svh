// DUT
// The includer defines BANKS, HOME_BANK, SETS, WAYS, SUPERPAGES, MISS_DEPTH and
// HISTORY, and drives rst_n, the lookup, fill, miss ready and broadcast inputs.
logic         rst_n;
logic         slot_open;
logic         lookup_valid;
bank_req_t    lookup;
logic         fill_valid;
walk_ans_t    fill;
logic         rsp_valid;
bank_rsp_t    rsp;
logic         miss_valid;
logic         miss_ready;
bank_req_t    miss;
logic         report_valid;
fill_report_t report;
logic         inv_valid;
inv_t         inv;
logic         inv_ack;
walk_ans_t    fill_home;  // the fill with the one-hot bank field that the tracker sets from the tag

always_comb begin
  fill_home      = fill;
  fill_home.bank = hs_pkg::NUM_BANKS'(1) << (fill.tag.vpn % BANKS);
end

hs_l2_bank #(
  .NUM_BANKS (BANKS),
  .BANK_INDEX(HOME_BANK),
  .SETS      (SETS),
  .WAYS      (WAYS),
  .SUPERPAGES(SUPERPAGES),
  .MISS_DEPTH(MISS_DEPTH),
  .HISTORY   (HISTORY)
) u_dut (
  .i_clk              (i_clk),
  .i_rst_n            (rst_n),
  .o_slot_open        (slot_open),
  .o_slot_open_next   (),
  .i_lookup_valid     (lookup_valid),
  .i_lookup           (lookup),
  .i_fill_valid       (fill_valid),
  .i_fill             (fill_home),
  .o_rsp_valid        (rsp_valid),
  .o_rsp              (rsp),
  .o_miss_valid       (miss_valid),
  .i_miss_ready       (miss_ready),
  .o_miss             (miss),
  .o_fill_report_valid(report_valid),
  .o_fill_report      (report),
  .i_inv_valid        (inv_valid),
  .i_inv              (inv),
  .o_inv_ack          (inv_ack)
);
