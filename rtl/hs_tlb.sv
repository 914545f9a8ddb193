// Hengshan-TLB top level: sixteen L1 TLBs, scheduler, L2 banks, miss tracker, walkers and AXI4 read master.
module hs_tlb
  import hs_pkg::*;
#(
  parameter int unsigned NUM_CORES       = hs_pkg::NUM_CORES,
  parameter int unsigned NUM_BANKS       = hs_pkg::NUM_BANKS,
  parameter int unsigned NUM_WALKERS     = hs_pkg::NUM_WALKERS,
  parameter int unsigned L1D_ENTRIES     = hs_pkg::L1D_ENTRIES,
  parameter int unsigned L1I_ENTRIES     = hs_pkg::L1I_ENTRIES,
  parameter int unsigned L1_MSHRS        = hs_pkg::L1_MSHRS,
  parameter int unsigned L2_SETS         = hs_pkg::L2_SETS,
  parameter int unsigned L2_WAYS         = hs_pkg::L2_WAYS,
  parameter int unsigned L2_SUPERPAGES   = hs_pkg::L2_SUPERPAGES,
  parameter int unsigned BANK_MISS_DEPTH = hs_pkg::BANK_MISS_DEPTH,
  parameter int unsigned TRACKER_ENTRIES = hs_pkg::TRACKER_ENTRIES,
  parameter int unsigned PENDING_DEPTH   = hs_pkg::PENDING_DEPTH,
  parameter int unsigned PWC_ENTRIES     = 64,
  parameter int unsigned GTLB_ENTRIES    = 128,
  localparam int unsigned NUM_PORTS      = 2 * NUM_CORES
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // LOOKUP PORTS
  input  logic        [NUM_PORTS-1:0] i_lookup_valid,
  output logic        [NUM_PORTS-1:0] o_lookup_ready,
  input  lookup_req_t [NUM_PORTS-1:0] i_lookup,
  output logic        [NUM_PORTS-1:0] o_answer_valid,
  output lookup_rsp_t [NUM_PORTS-1:0] o_answer,

  // FENCE BUS
  input  logic        [NUM_CORES-1:0] i_fence_valid,
  input  fence_t      [NUM_CORES-1:0] i_fence,
  output logic        [NUM_CORES-1:0] o_fence_done,

  // CROSS-CLUSTER PORT
  input  logic                    i_xc_enable,
  output logic                    o_xc_req_valid,
  output xc_req_t                 o_xc_req,
  input  logic                    i_xc_ack_valid,
  input  xc_ack_t                 i_xc_ack,
  input  logic                    i_xc_req_valid,
  input  xc_req_t                 i_xc_req,
  output logic                    o_xc_ack_valid,
  output xc_ack_t                 o_xc_ack,

  // AXI4 READ MASTER
  output logic                    o_axi_arvalid,
  input  logic                    i_axi_arready,
  output logic [AXI_ID_W-1:0]     o_axi_arid,
  output logic [AXI_ADDR_W-1:0]   o_axi_araddr,
  output logic [7:0]              o_axi_arlen,
  output logic [2:0]              o_axi_arsize,
  output logic [1:0]              o_axi_arburst,
  output logic [3:0]              o_axi_arcache,
  output logic [2:0]              o_axi_arprot,
  input  logic                    i_axi_rvalid,
  output logic                    o_axi_rready,
  input  logic [AXI_ID_W-1:0]     i_axi_rid,
  input  logic [AXI_DATA_W-1:0]   i_axi_rdata,
  input  logic [1:0]              i_axi_rresp,
  input  logic                    i_axi_rlast
);

  // INTERNAL NETS
  logic         [NUM_PORTS-1:0] miss_valid;
  miss_req_t    [NUM_PORTS-1:0] miss;
  logic         [NUM_PORTS-1:0] miss_credit;
  logic         [NUM_PORTS-1:0] fill_valid;
  l1_fill_t     [NUM_PORTS-1:0] fill;

  logic         [NUM_BANKS-1:0] slot_open;  // offers as the banks register them
  logic         [NUM_BANKS-1:0] slot_open_next;
  logic         [NUM_BANKS-1:0] bank_lookup_valid;
  bank_req_t    [NUM_BANKS-1:0] bank_lookup;
  logic         [NUM_BANKS-1:0] bank_fill_valid;
  walk_ans_t                    bank_fill;
  logic         [NUM_BANKS-1:0] bank_rsp_valid;
  bank_rsp_t    [NUM_BANKS-1:0] bank_rsp;
  logic         [NUM_BANKS-1:0] bank_miss_valid;
  logic         [NUM_BANKS-1:0] bank_miss_ready;
  bank_req_t    [NUM_BANKS-1:0] bank_miss;
  logic         [NUM_BANKS-1:0] fill_report_valid;
  fill_report_t [NUM_BANKS-1:0] fill_report;

  logic                         walk_req_valid;
  logic                         walk_req_ready;
  walk_req_t                    walk_req;
  logic                         walk_done_valid;
  walk_done_t                   walk_done;
  logic                         walk_ans_valid;
  logic                         walk_ans_ready;
  walk_ans_t                    walk_ans;

  logic                         rd_valid;
  logic                         rd_ready;
  rd_req_t                      rd;
  logic                         beat_valid;
  rd_beat_t                     beat;

  logic                         inv_valid;
  inv_t                         inv;
  logic         [NUM_PORTS-1:0] l1_inv_ack;
  logic         [NUM_BANKS-1:0] bank_inv_ack;
  logic                         walker_inv_ack;

  // SHOOTDOWN ENGINE
  hs_shootdown #(
    .NUM_CORES(NUM_CORES),
    .NUM_BANKS(NUM_BANKS)
  ) u_shootdown (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_fence_valid   (i_fence_valid),
    .i_fence         (i_fence),
    .o_fence_done    (o_fence_done),
    .i_xc_enable     (i_xc_enable),
    .o_xc_req_valid  (o_xc_req_valid),
    .o_xc_req        (o_xc_req),
    .i_xc_ack_valid  (i_xc_ack_valid),
    .i_xc_ack        (i_xc_ack),
    .i_xc_req_valid  (i_xc_req_valid),
    .i_xc_req        (i_xc_req),
    .o_xc_ack_valid  (o_xc_ack_valid),
    .o_xc_ack        (o_xc_ack),
    .o_inv_valid     (inv_valid),
    .o_inv           (inv),
    .i_l1_inv_ack    (l1_inv_ack),
    .i_bank_inv_ack  (bank_inv_ack),
    .i_walker_inv_ack(walker_inv_ack)
  );

  // L1 TLBS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_l1
    hs_l1_tlb #(
      .ENTRIES((port % 2 == 1) ? L1I_ENTRIES : L1D_ENTRIES),
      .MSHRS  (L1_MSHRS)
    ) u_l1_tlb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lookup_valid(i_lookup_valid[port]),
      .o_lookup_ready(o_lookup_ready[port]),
      .i_lookup      (i_lookup[port]),
      .o_answer_valid(o_answer_valid[port]),
      .o_answer      (o_answer[port]),
      .o_miss_valid  (miss_valid[port]),
      .o_miss        (miss[port]),
      .i_miss_credit (miss_credit[port]),
      .i_fill_valid  (fill_valid[port]),
      .i_fill        (fill[port]),
      .i_inv_valid   (inv_valid),
      .i_inv         (inv),
      .o_inv_ack     (l1_inv_ack[port])
    );
  end

  // REQUEST SCHEDULER
  hs_sched #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_BANKS(NUM_BANKS)
  ) u_sched (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_miss_valid    (miss_valid),
    .i_miss          (miss),
    .o_miss_credit   (miss_credit),
    .i_slot_open_next(slot_open_next),
    .o_lookup_valid  (bank_lookup_valid),
    .o_lookup        (bank_lookup),
    .i_walk_ans_valid(walk_ans_valid),
    .o_walk_ans_ready(walk_ans_ready),
    .i_walk_ans      (walk_ans),
    .o_fill_valid    (bank_fill_valid),
    .o_fill          (bank_fill)
  );

  // L2 BANKS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    hs_l2_bank #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_INDEX(bank),
      .SETS      (L2_SETS),
      .WAYS      (L2_WAYS),
      .SUPERPAGES(L2_SUPERPAGES),
      .MISS_DEPTH(BANK_MISS_DEPTH)
    ) u_l2_bank (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_slot_open        (slot_open[bank]),
      .o_slot_open_next   (slot_open_next[bank]),
      .i_lookup_valid     (bank_lookup_valid[bank]),
      .i_lookup           (bank_lookup[bank]),
      .i_fill_valid       (bank_fill_valid[bank]),
      .i_fill             (bank_fill),
      .o_rsp_valid        (bank_rsp_valid[bank]),
      .o_rsp              (bank_rsp[bank]),
      .o_miss_valid       (bank_miss_valid[bank]),
      .i_miss_ready       (bank_miss_ready[bank]),
      .o_miss             (bank_miss[bank]),
      .o_fill_report_valid(fill_report_valid[bank]),
      .o_fill_report      (fill_report[bank]),
      .i_inv_valid        (inv_valid),
      .i_inv              (inv),
      .o_inv_ack          (bank_inv_ack[bank])
    );
  end

  // RESPONSE NETWORK
  hs_resp_net #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_BANKS(NUM_BANKS)
  ) u_resp_net (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_rsp_valid(bank_rsp_valid),
    .i_rsp      (bank_rsp),
    .o_fill_valid(fill_valid),
    .o_fill     (fill)
  );

  // MISS TRACKER
  hs_miss_tracker #(
    .NUM_BANKS    (NUM_BANKS),
    .ENTRIES      (TRACKER_ENTRIES),
    .PENDING_DEPTH(PENDING_DEPTH)
  ) u_miss_tracker (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_miss_valid       (bank_miss_valid),
    .o_miss_ready       (bank_miss_ready),
    .i_miss             (bank_miss),
    .o_walk_req_valid   (walk_req_valid),
    .i_walk_req_ready   (walk_req_ready),
    .o_walk_req         (walk_req),
    .i_walk_done_valid  (walk_done_valid),
    .i_walk_done        (walk_done),
    .o_walk_ans_valid   (walk_ans_valid),
    .i_walk_ans_ready   (walk_ans_ready),
    .o_walk_ans         (walk_ans),
    .i_fill_report_valid(fill_report_valid),
    .i_fill_report      (fill_report),
    .i_inv_valid        (inv_valid),
    .i_inv              (inv)
  );

  // WALKER POOL
  hs_walker_pool #(
    .NUM_WALKERS (NUM_WALKERS),
    .PWC_ENTRIES (PWC_ENTRIES),
    .GTLB_ENTRIES(GTLB_ENTRIES)
  ) u_walker_pool (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_walk_req_valid (walk_req_valid),
    .o_walk_req_ready (walk_req_ready),
    .i_walk_req       (walk_req),
    .o_walk_done_valid(walk_done_valid),
    .o_walk_done      (walk_done),
    .o_rd_valid       (rd_valid),
    .i_rd_ready       (rd_ready),
    .o_rd             (rd),
    .i_beat_valid     (beat_valid),
    .i_beat           (beat),
    .i_inv_valid      (inv_valid),
    .i_inv            (inv),
    .o_inv_ack        (walker_inv_ack)
  );

  // AXI4 READ MASTER
  hs_axi_rd #(
    .NUM_IDS(NUM_WALKERS)
  ) u_axi_rd (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_rd_valid   (rd_valid),
    .o_rd_ready   (rd_ready),
    .i_rd         (rd),
    .o_beat_valid (beat_valid),
    .o_beat       (beat),
    .o_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready),
    .o_axi_arid   (o_axi_arid),
    .o_axi_araddr (o_axi_araddr),
    .o_axi_arlen  (o_axi_arlen),
    .o_axi_arsize (o_axi_arsize),
    .o_axi_arburst(o_axi_arburst),
    .o_axi_arcache(o_axi_arcache),
    .o_axi_arprot (o_axi_arprot),
    .i_axi_rvalid (i_axi_rvalid),
    .o_axi_rready (o_axi_rready),
    .i_axi_rid    (i_axi_rid),
    .i_axi_rdata  (i_axi_rdata),
    .i_axi_rresp  (i_axi_rresp),
    .i_axi_rlast  (i_axi_rlast)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_WALKERS <= (1 << AXI_ID_W))
    else $fatal(1, "every walker needs an AXI ID of its own");
    assert (NUM_PORTS <= MAX_PORTS)
    else $fatal(1, "port fields are sized for MAX_PORTS");
  end

  // The scheduler keeps its own copy of the offers, which must follow the banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_assert_slot
    a_slot_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bank_lookup_valid[bank] || bank_fill_valid[bank] |-> $past(slot_open[bank]));
  end
`endif

endmodule
