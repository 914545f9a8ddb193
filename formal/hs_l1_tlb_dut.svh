// L1 TLB under test, included by each of its harnesses.
logic        dut_rst_n;
logic        lookup_valid;
logic        lookup_ready;
lookup_req_t lookup;
logic        answer_valid;
lookup_rsp_t answer;
logic        miss_valid;
miss_req_t   miss;
logic        miss_credit;
logic        fill_valid;
l1_fill_t    fill;
logic        inv_valid;
inv_t        inv;
logic        inv_ack;

hs_l1_tlb #(
    .ENTRIES(ENTRIES),
    .MSHRS  (MSHRS),
    .CREDITS(CREDITS)
) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (dut_rst_n),
    .i_lookup_valid(lookup_valid),
    .o_lookup_ready(lookup_ready),
    .i_lookup      (lookup),
    .o_answer_valid(answer_valid),
    .o_answer      (answer),
    .o_miss_valid  (miss_valid),
    .o_miss        (miss),
    .i_miss_credit (miss_credit),
    .i_fill_valid  (fill_valid),
    .i_fill        (fill),
    .i_inv_valid   (inv_valid),
    .i_inv         (inv),
    .o_inv_ack     (inv_ack)
);
