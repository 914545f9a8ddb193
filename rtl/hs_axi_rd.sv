// AXI4 read master for page-table reads, one read outstanding per ID.
module hs_axi_rd
  import hs_pkg::AXI_ID_W, hs_pkg::AXI_ADDR_W, hs_pkg::AXI_DATA_W, hs_pkg::LINE_BEATS;
  import hs_pkg::rd_req_t, hs_pkg::rd_beat_t;
#(
    parameter int unsigned NUM_IDS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // READ REQUESTS AND BEATS
    input  logic     i_rd_valid,
    output logic     o_rd_ready,
    input  rd_req_t  i_rd,
    output logic     o_beat_valid,
    output rd_beat_t o_beat,

    // AXI4 READ ADDRESS
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,

    // AXI4 READ DATA
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast
);

  localparam int unsigned BEAT_W = $clog2(LINE_BEATS);
  localparam logic [7:0] LEN_PTE = 8'd0;
  localparam logic [7:0] LEN_LINE = 8'(LINE_BEATS - 1);
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_WB_RWA = 4'b1111;
  localparam logic [2:0] PROT_PRIV = 3'b001;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned LINE_BYTES_W = $clog2(LINE_BEATS * AXI_DATA_W / 8);
  localparam int unsigned PTE_BYTES_W = $clog2(AXI_DATA_W / 8);

  // READ TRACKING
  logic     [   NUM_IDS-1:0]             busy_r;  // accepted, last beat not yet seen
  logic     [   NUM_IDS-1:0]             line_r;  // the read is a burst
  logic     [   NUM_IDS-1:0][BEAT_W-1:0] beat_count_r;
  logic     [   NUM_IDS-1:0]             expecting;  // address sent, so beats may come
  logic                                  id_free;

  // ADDRESS CHANNEL
  logic                                  rd_fire;
  logic                                  ar_fire;
  logic                                  ar_valid_r;
  logic     [  AXI_ID_W-1:0]             ar_id_r;
  logic     [AXI_ADDR_W-1:0]             ar_addr_r;
  logic                                  ar_line_r;

  // DATA CHANNEL
  logic                                  r_fire;
  logic                                  r_known;
  logic                                  beat_valid_r;
  rd_beat_t                              beat_r;

  function automatic logic [NUM_IDS-1:0] id_onehot(logic [AXI_ID_W-1:0] id);
    logic [NUM_IDS-1:0] result;
    for (int index = 0; index < NUM_IDS; index++) begin
      result[index] = (id == AXI_ID_W'(index));
    end
    return result;
  endfunction

  logic [NUM_IDS-1:0] rd_id_onehot;
  logic [NUM_IDS-1:0] ar_id_onehot;
  logic [NUM_IDS-1:0] r_id_onehot;

  assign rd_id_onehot = id_onehot(i_rd.id);
  assign ar_id_onehot = id_onehot(ar_id_r);
  assign r_id_onehot  = id_onehot(i_axi_rid);

  // REQUEST INTAKE
  // A new read for an ID waits until the last beat of its previous read.
  assign id_free    = (|rd_id_onehot) && !(|(busy_r & rd_id_onehot));
  assign o_rd_ready = i_rst_n && (!ar_valid_r || i_axi_arready) && id_free;
  assign rd_fire    = i_rd_valid && o_rd_ready;
  assign ar_fire    = o_axi_arvalid && i_axi_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (rd_fire) begin
      ar_valid_r <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire) begin
      ar_id_r   <= i_rd.id;
      ar_addr_r <= i_rd.addr;
      ar_line_r <= i_rd.line;
    end
  end

  assign o_axi_arvalid = ar_valid_r && i_rst_n;
  assign o_axi_arid    = ar_id_r;
  assign o_axi_araddr  = ar_addr_r;
  assign o_axi_arlen   = ar_line_r ? LEN_LINE : LEN_PTE;
  assign o_axi_arsize  = SIZE_8_BYTES;
  assign o_axi_arburst = BURST_INCR;
  assign o_axi_arcache = CACHE_WB_RWA;
  assign o_axi_arprot  = PROT_PRIV;

  // OUTSTANDING READS
  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) begin
      expecting[id] = busy_r[id] && !(ar_valid_r && (ar_id_r == AXI_ID_W'(id)));
    end
  end

  assign o_axi_rready = i_rst_n;
  assign r_fire       = i_axi_rvalid && o_axi_rready;
  assign r_known      = |(expecting & r_id_onehot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        if (rd_fire && (i_rd.id == AXI_ID_W'(id))) begin
          busy_r[id] <= 1'b1;
        end else if (r_fire && r_known && i_axi_rlast && (i_axi_rid == AXI_ID_W'(id))) begin
          busy_r[id] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < NUM_IDS; id++) begin
      if (rd_fire && (i_rd.id == AXI_ID_W'(id))) begin
        line_r[id]       <= i_rd.line;
        beat_count_r[id] <= '0;
      end else if (r_fire && r_known && (i_axi_rid == AXI_ID_W'(id))) begin
        beat_count_r[id] <= beat_count_r[id] + 1'b1;
      end
    end
  end

  // BEAT OUTPUT
  // A beat for an ID with nothing outstanding is dropped here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= r_fire && r_known;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      beat_r.id    <= i_axi_rid;
      beat_r.data  <= i_axi_rdata;
      beat_r.error <= (i_axi_rresp == RESP_SLVERR) || (i_axi_rresp == RESP_DECERR);
      beat_r.last  <= i_axi_rlast;
    end
  end

  assign o_beat_valid = beat_valid_r && i_rst_n;
  assign o_beat       = beat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_IDS <= (1 << AXI_ID_W))
    else $fatal(1, "hs_axi_rd: %0d IDs do not fit the ID field", NUM_IDS);
    assert (LINE_BEATS == (1 << BEAT_W))
    else $fatal(1, "hs_axi_rd: line beats must be a power of two");
  end

  // Checker views of the handshakes.
  localparam int unsigned AR_BITS = AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2 + 4 + 3;

  logic               rd_hold;
  logic               ar_hold;
  logic [AR_BITS-1:0] ar_bundle;

  assign rd_hold = i_rd_valid && !o_rd_ready;
  assign ar_hold = o_axi_arvalid && !i_axi_arready;
  assign ar_bundle = {
    o_axi_arid, o_axi_araddr, o_axi_arlen, o_axi_arsize, o_axi_arburst, o_axi_arcache, o_axi_arprot
  };

  logic r_line;
  logic r_first;
  logic r_last_due;

  always_comb begin
    r_line     = 1'b0;
    r_first    = 1'b0;
    r_last_due = 1'b0;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (r_id_onehot[id]) begin
        r_line     = line_r[id];
        r_first    = (beat_count_r[id] == '0);
        r_last_due = !line_r[id] || (beat_count_r[id] == BEAT_W'(LINE_BEATS - 1));
      end
    end
  end

  // requests
  a_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_hold |=> i_rd_valid);
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_hold |=> $stable(i_rd));
  a_rd_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> (32'(i_rd.id) < NUM_IDS));
  a_rd_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |->
      (i_rd.line ? (i_rd.addr[LINE_BYTES_W-1:0] == '0) : (i_rd.addr[PTE_BYTES_W-1:0] == '0)));

  // AXI4 address channel
  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hold |=> o_axi_arvalid);
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hold |=> $stable(ar_bundle));

  // Checker copy of the reads whose address has been sent.
  logic [NUM_IDS-1:0] check_sent_q;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_sent_q <= '0;
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        if (ar_fire && (ar_id_r == AXI_ID_W'(id))) begin
          check_sent_q[id] <= 1'b1;
        end else if (r_fire && i_axi_rlast && (i_axi_rid == AXI_ID_W'(id))) begin
          check_sent_q[id] <= 1'b0;
        end
      end
    end
  end

  a_ar_one_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |-> !(|(check_sent_q & ar_id_onehot)));
  a_sent_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_sent_q == expecting);
  a_ar_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |-> (|(busy_r & ar_id_onehot)));

  // AXI4 data channel
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> r_known);
  a_rlast_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire && r_known |-> i_axi_rlast == r_last_due);
  a_pte_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire && r_known && !r_line |-> r_first);
`endif

endmodule
