// Formal harness of the AXI4 read master at two IDs.
module hs_axi_rd_formal
  import hs_pkg::AXI_ID_W, hs_pkg::AXI_ADDR_W, hs_pkg::AXI_DATA_W, hs_pkg::LINE_BEATS;
  import hs_pkg::rd_req_t, hs_pkg::rd_beat_t;
#(
    parameter int unsigned NUM_IDS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    input logic                  i_rd_valid,
    input rd_req_t               i_rd,
    input logic                  i_axi_arready,
    input logic                  i_axi_rvalid,
    input logic [  AXI_ID_W-1:0] i_axi_rid,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast
);

  localparam int unsigned BEAT_W = $clog2(LINE_BEATS);
  localparam int unsigned PTE_BYTES_W = $clog2(AXI_DATA_W / 8);
  localparam int unsigned LINE_BYTES_W = $clog2(LINE_BEATS * AXI_DATA_W / 8);

  logic                  rd_ready;
  logic                  beat_valid;
  rd_beat_t              beat;
  logic                  arvalid;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  rready;

  hs_axi_rd #(
      .NUM_IDS(NUM_IDS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (i_rd_valid),
      .o_rd_ready   (rd_ready),
      .i_rd         (i_rd),
      .o_beat_valid (beat_valid),
      .o_beat       (beat),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast)
  );

  // RESET AT THE START
  // Reset may also come back at any later cycle, in the middle of traffic.
  logic start_r = 1'b1;

  always @(posedge i_clk) start_r <= 1'b0;

  always_comb begin
    if (start_r) assume (!i_rst_n);
  end

  // HANDSHAKE VIEWS
  localparam int unsigned AR_BITS = AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2 + 4 + 3;

  logic               ar_fire;
  logic               r_fire;
  logic [AR_BITS-1:0] ar_bundle;

  assign ar_fire   = arvalid && i_axi_arready;
  assign r_fire    = i_axi_rvalid && rready;
  assign ar_bundle = {arid, araddr, arlen, arsize, arburst, arcache, arprot};

  // SLAVE MODEL
  // Reads whose address has been taken, with the beats still due.
  logic [NUM_IDS-1:0]             open_r;
  logic [NUM_IDS-1:0][       8:0] beats_left_r;
  logic [NUM_IDS-1:0][BEAT_W-1:0] beats_sent_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        if (ar_fire && arid == AXI_ID_W'(id)) begin
          open_r[id]       <= 1'b1;
          beats_left_r[id] <= 9'(arlen) + 9'd1;
          beats_sent_r[id] <= '0;
        end else if (r_fire && i_axi_rid == AXI_ID_W'(id) && open_r[id]) begin
          beats_left_r[id] <= beats_left_r[id] - 9'd1;
          beats_sent_r[id] <= beats_sent_r[id] + 1'b1;
          if (i_axi_rlast) open_r[id] <= 1'b0;
        end
      end
    end
  end

  // A beat of an open read carries RLAST exactly on its last beat. A beat for
  // an ID with nothing open is allowed, since the master must drop it.
  logic rid_open;
  logic rid_last_due;

  always_comb begin
    rid_open     = 1'b0;
    rid_last_due = 1'b0;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (i_axi_rid == AXI_ID_W'(id)) begin
        rid_open     = open_r[id];
        rid_last_due = beats_left_r[id] == 9'd1;
      end
    end
  end

  always_comb begin
    if (i_rst_n && i_axi_rvalid && rid_open) assume (i_axi_rlast == rid_last_due);
  end

  // REQUESTER MODEL
  // The walker pool holds a request until ready, names one of its own IDs and aligns the address.
  logic    rd_hold_q;
  rd_req_t rd_q;

  always @(posedge i_clk) begin
    rd_hold_q <= i_rst_n && i_rd_valid && !rd_ready;
    rd_q      <= i_rd;
  end

  always_comb begin
    if (i_rst_n && rd_hold_q) assume (i_rd_valid && i_rd == rd_q);
    if (i_rd_valid) begin
      assume (32'(i_rd.id) < NUM_IDS);
      if (i_rd.line) assume (i_rd.addr[LINE_BYTES_W-1:0] == '0);
      else assume (i_rd.addr[PTE_BYTES_W-1:0] == '0);
    end
  end

  // PAST VALUES
  logic               past_valid_r = 1'b0;
  logic               past_rst_n;
  logic               ar_hold_q;
  logic [AR_BITS-1:0] ar_bundle_q;
  logic               beat_due_q;
  logic [AXI_ID_W-1:0] beat_id_q;
  logic [AXI_DATA_W-1:0] beat_data_q;
  logic                beat_last_q;

  always @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    past_rst_n   <= i_rst_n;
    ar_hold_q    <= arvalid && !i_axi_arready;
    ar_bundle_q  <= ar_bundle;
    beat_due_q   <= r_fire && rid_open;
    beat_id_q    <= i_axi_rid;
    beat_data_q  <= i_axi_rdata;
    beat_last_q  <= i_axi_rlast;
  end

  // PROPERTIES
  always @(posedge i_clk) begin
    // nothing is accepted or offered in reset
    if (!i_rst_n) begin
      a_reset_quiet : assert (!rd_ready && !arvalid && !rready && !beat_valid);
    end

    if (i_rst_n) begin
      a_rready_high : assert (rready);

      // one read per ID on the bus
      if (ar_fire) a_one_read_per_id : assert (!open_r[arid[0+:$clog2(NUM_IDS)]] && 32'(arid) < NUM_IDS);

      // ARVALID held until ARREADY, with a stable payload
      if (past_valid_r && past_rst_n && ar_hold_q) begin
        a_arvalid_held : assert (arvalid);
        a_ar_stable : assert (ar_bundle == ar_bundle_q);
      end

      a_ar_fixed : assert (!arvalid || (arsize == 3'd3 && arburst == 2'b01 && arcache == 4'b1111
                                        && arprot == 3'b001 && (arlen == 8'd0 || arlen == 8'(LINE_BEATS - 1))));

      // every beat of an open read is passed on once, the next cycle, and no other beat
      if (past_valid_r && past_rst_n) begin
        a_beat_forwarded : assert (beat_valid == beat_due_q);
        if (beat_valid) begin
          a_beat_payload : assert (beat.id == beat_id_q && beat.data == beat_data_q && beat.last == beat_last_q);
        end
      end
    end
  end

  // slave model consistency, which also helps the induction
  always @(posedge i_clk) begin
    for (int id = 0; id < NUM_IDS; id++) begin
      if (i_rst_n && open_r[id]) assert (beats_left_r[id] != 9'd0);
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      c_burst_done : cover (r_fire && i_axi_rid == AXI_ID_W'(0) && open_r[0] && i_axi_rlast
                           && beats_sent_r[0] == BEAT_W'(LINE_BEATS - 1));
      c_two_open : cover (&open_r);
    end
  end

endmodule
