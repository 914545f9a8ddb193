// Unit testbench of the AXI4 read master against a randomized AXI4 slave.
module tb_axi_rd;
  import hs_pkg::*;

  localparam int unsigned NUM_IDS = 16;
  localparam int unsigned RUN_CYCLES = 40000;
  localparam int unsigned DRAIN_CYCLES = 4000;
  localparam int unsigned WATCHDOG = RUN_CYCLES + DRAIN_CYCLES + 1000;
  localparam int unsigned READ_BOUND = 5000;  // cycles from acceptance to last beat

  // DUT PORTS
  logic                      clk;
  logic                      rst_n;
  logic                      rd_valid;
  logic                      rd_ready;
  rd_req_t                   rd;
  logic                      beat_valid;
  rd_beat_t                  beat;
  logic                      arvalid;
  logic                      arready;
  logic     [  AXI_ID_W-1:0] arid;
  logic     [AXI_ADDR_W-1:0] araddr;
  logic     [           7:0] arlen;
  logic     [           2:0] arsize;
  logic     [           1:0] arburst;
  logic     [           3:0] arcache;
  logic     [           2:0] arprot;
  logic                      rvalid;
  logic                      rready;
  logic     [  AXI_ID_W-1:0] rid;
  logic     [AXI_DATA_W-1:0] rdata;
  logic     [           1:0] rresp;
  logic                      rlast;

  hs_axi_rd #(
      .NUM_IDS(NUM_IDS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rd_valid   (rd_valid),
      .o_rd_ready   (rd_ready),
      .i_rd         (rd),
      .o_beat_valid (beat_valid),
      .o_beat       (beat),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SCOREBOARD
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("axi_rd: cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [AXI_DATA_W-1:0] beat_data(logic [AXI_ADDR_W-1:0] addr,
                                                      int unsigned index, int unsigned salt);
    logic [AXI_DATA_W-1:0] value;
    value = {addr[31:0] ^ 32'h9e37_79b9, salt ^ (index * 32'h85eb_ca6b)};
    return value ^ {addr[55:40], 48'(addr[39:32] + 8'(index))};
  endfunction

  // MODELS
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    bit                    line;
    int unsigned           next_beat;
    int unsigned           salt;
    int unsigned           started;
  } slave_read_t;

  rd_req_t     ar_expected         [      $];  // accepted, address not yet seen
  bit          busy                [NUM_IDS];  // accepted, last beat not yet sent
  int unsigned accepted_at         [NUM_IDS];
  bit          slave_active        [NUM_IDS];
  slave_read_t slave_read          [NUM_IDS];
  bit          beat_expected;
  rd_beat_t    beat_model;

  // RANDOM KNOBS, redrawn in phases
  int unsigned rd_rate;
  int unsigned arready_rate;
  int unsigned rvalid_rate;
  int unsigned error_rate;
  int unsigned line_rate;

  // COUNTS
  int unsigned reads_accepted;
  int unsigned reads_done;
  int unsigned lines_done;
  int unsigned error_beats;
  int unsigned interleaves;
  int unsigned resets_seen;
  int unsigned first_cycle_accepts;
  int unsigned arready_stalls;
  int unsigned id_stalls;
  int unsigned last_rid;
  bit          last_beat_mid_burst;
  int unsigned reset_left;
  int unsigned next_reset;
  bit          first_after_reset;
  bit          draining;

  function automatic rd_req_t random_request();
    rd_req_t request;
    request.id   = AXI_ID_W'($urandom_range(NUM_IDS - 1));
    request.line = ($urandom_range(99) < line_rate);
    request.addr = AXI_ADDR_W'({$urandom(), $urandom()});
    if (request.line) begin
      request.addr[5:0] = '0;
    end else begin
      request.addr[2:0] = '0;
    end
    return request;
  endfunction

  task automatic reset_models();
    ar_expected.delete();
    for (int id = 0; id < NUM_IDS; id++) begin
      busy[id]         = 1'b0;
      slave_active[id] = 1'b0;
    end
    beat_expected = 1'b0;
  endtask

  task automatic new_phase();
    rd_rate      = $urandom_range(100, 20);
    arready_rate = $urandom_range(100, 15);
    rvalid_rate  = $urandom_range(100, 20);
    error_rate   = $urandom_range(10);
    line_rate    = $urandom_range(90, 10);
  endtask

  // CYCLE
  initial begin
    passed              = 0;
    failed              = 0;
    cycle               = 0;
    reads_accepted      = 0;
    reads_done          = 0;
    lines_done          = 0;
    error_beats         = 0;
    interleaves         = 0;
    resets_seen         = 0;
    first_cycle_accepts = 0;
    arready_stalls      = 0;
    id_stalls           = 0;
    last_rid            = 0;
    last_beat_mid_burst = 1'b0;
    reset_left          = 4;
    next_reset          = $urandom_range(6000, 1500);
    first_after_reset   = 1'b0;
    draining            = 1'b0;
    rst_n               = 1'b0;
    rd_valid            = 1'b0;
    rd                  = '0;
    arready             = 1'b0;
    rvalid              = 1'b0;
    rid                 = '0;
    rdata               = '0;
    rresp               = '0;
    rlast               = 1'b0;
    reset_models();
    new_phase();
  end

  always @(posedge clk) begin
    bit          rd_fire;
    bit          ar_fire;
    bit          r_fire;
    bit          ready_model;
    int unsigned candidates    [$];
    bit          check_first;
    bit          holding_reset;

    cycle++;
    check_first       = first_after_reset;
    first_after_reset = 1'b0;
    if (cycle > WATCHDOG) begin
      $fatal(1, "axi_rd: watchdog expired at cycle %0d", cycle);
    end

    if (!rst_n) begin
      // RESET
      check(!rd_ready && !arvalid && !rready && !beat_valid, "a port is open during reset");
      reset_models();
    end else begin
      check(rready, "RREADY low outside reset");

      // REQUEST SIDE
      ready_model = (ar_expected.size() == 0 || arready) && !busy[rd.id];
      if (rd_valid) begin
        check(rd_ready == ready_model, $sformatf("o_rd_ready %0b, model %0b", rd_ready, ready_model
              ));
        if (!rd_ready && busy[rd.id]) begin
          id_stalls++;
        end else if (!rd_ready) begin
          arready_stalls++;
        end
      end
      if (check_first) begin
        check(rd_valid && rd_ready, "read not accepted in the first cycle after reset");
        first_cycle_accepts++;
      end
      rd_fire = rd_valid && rd_ready;
      ar_fire = arvalid && arready;
      r_fire  = rvalid && rready;

      // ADDRESS CHECK
      if (ar_fire) begin
        rd_req_t head;
        check(ar_expected.size() != 0, "AR without an accepted read");
        if (ar_expected.size() != 0) begin
          head = ar_expected.pop_front();
          check(arid == head.id, $sformatf("ARID %0d, expected %0d", arid, head.id));
          check(araddr == head.addr, "ARADDR differs from the request");
          check(arlen == (head.line ? 8'd7 : 8'd0), $sformatf("ARLEN %0d", arlen));
          check(arsize == 3'd3 && arburst == 2'b01, "ARSIZE or ARBURST");
          check(arcache == 4'b1111 && arprot == 3'b001, "ARCACHE or ARPROT");
          check(!slave_active[head.id], "second read outstanding on one ID");
          slave_active[head.id]         = 1'b1;
          slave_read[head.id].addr      = head.addr;
          slave_read[head.id].line      = head.line;
          slave_read[head.id].next_beat = 0;
          slave_read[head.id].salt      = $urandom();
          slave_read[head.id].started   = accepted_at[head.id];
        end
      end

      // BEAT CHECK
      check(beat_valid == beat_expected, $sformatf(
            "beat valid %0b, expected %0b", beat_valid, beat_expected));
      if (beat_valid && beat_expected) begin
        check(beat == beat_model, $sformatf(
              "beat id %0d data %h error %0b last %0b, expected id %0d data %h error %0b last %0b",
              beat.id,
              beat.data,
              beat.error,
              beat.last,
              beat_model.id,
              beat_model.data,
              beat_model.error,
              beat_model.last
              ));
      end
      beat_expected = 1'b0;

      // DATA HANDSHAKE
      if (r_fire) begin
        slave_read[rid].next_beat++;
        beat_expected    = 1'b1;
        beat_model.id    = rid;
        beat_model.data  = rdata;
        beat_model.error = rresp[1];
        beat_model.last  = rlast;
        if (rresp[1]) begin
          error_beats++;
        end
        if (last_beat_mid_burst && (32'(rid) != last_rid)) begin
          interleaves++;
        end
        last_rid            = 32'(rid);
        last_beat_mid_burst = !rlast;
        if (rlast) begin
          check(cycle - slave_read[rid].started <= READ_BOUND, "read took too long");
          slave_active[rid] = 1'b0;
          busy[rid]         = 1'b0;
          reads_done++;
          if (slave_read[rid].line) begin
            lines_done++;
          end
        end
      end

      if (rd_fire) begin
        ar_expected.push_back(rd);
        busy[rd.id]        = 1'b1;
        accepted_at[rd.id] = cycle;
        reads_accepted++;
      end
    end

    // NEXT RESET
    if (!draining && cycle == next_reset) begin
      reset_left = $urandom_range(4, 1);
      resets_seen++;
      next_reset = cycle + $urandom_range(9000, 2000);
    end
    if (cycle >= RUN_CYCLES) begin
      draining = 1'b1;
    end
    if (cycle % 1000 == 0) begin
      new_phase();
    end

    holding_reset = (reset_left != 0);
    if (reset_left != 0) begin
      reset_left--;
      rst_n    <= 1'b0;
      rd_valid <= 1'b0;
      arready  <= 1'b0;
      rvalid   <= 1'b0;
    end else begin
      rst_n <= 1'b1;
      first_after_reset = !rst_n && !draining;
    end

    if (!holding_reset) begin
      // REQUEST DRIVER
      // The next request is offered as soon as the last one is taken, and a
      // request is also offered in the first cycle after every reset.
      if (!rd_valid || (rst_n && rd_ready) || !rst_n) begin
        if (!draining && (first_after_reset || $urandom_range(99) < rd_rate)) begin
          rd_valid <= 1'b1;
          rd       <= random_request();
        end else begin
          rd_valid <= 1'b0;
        end
      end

      // SLAVE ADDRESS READY
      arready <= ($urandom_range(99) < arready_rate);

      // SLAVE DATA
      candidates.delete();
      for (int id = 0; id < NUM_IDS; id++) begin
        if (slave_active[id] && !(r_fire && rlast && (32'(rid) == id))) begin
          candidates.push_back(id);
        end
      end
      if (rst_n && candidates.size() != 0 && ($urandom_range(99) < rvalid_rate)) begin
        logic        [AXI_ID_W-1:0] pick;
        int unsigned                index;
        pick  = AXI_ID_W'(candidates[$urandom_range(candidates.size()-1)]);
        index = slave_read[pick].next_beat;
        rvalid <= 1'b1;
        rid    <= pick;
        rdata  <= beat_data(slave_read[pick].addr, index, slave_read[pick].salt);
        rresp  <= ($urandom_range(99) < error_rate) ? 2'($urandom_range(3, 2)) : 2'b00;
        rlast  <= slave_read[pick].line ? (index == 7) : 1'b1;
      end else begin
        rvalid <= 1'b0;
        rid    <= AXI_ID_W'($urandom());
        rdata  <= {$urandom(), $urandom()};
        rresp  <= 2'($urandom());
        rlast  <= 1'($urandom());
      end
    end

    // END OF TEST
    if (draining && rst_n && reset_left == 0 && !rd_valid && ar_expected.size() == 0) begin
      bit idle;
      idle = 1'b1;
      for (int id = 0; id < NUM_IDS; id++) begin
        idle = idle && !busy[id];
      end
      if (idle && !beat_expected) begin
        check(reads_accepted > 1000, "too few reads");
        check(lines_done > 100 && (reads_done - lines_done) > 100, "lines and single reads both");
        check(error_beats > 10, "error responses seen");
        check(interleaves > 10, "interleaved bursts seen");
        check(resets_seen >= 3, "resets in mid-traffic");
        check(first_cycle_accepts == resets_seen + 1, "access in the first cycle after each reset");
        check(id_stalls > 10 && arready_stalls > 10, "both stall causes seen");
        $display("axi_rd: %0d reads, %0d lines, %0d error beats, %0d interleaves, %0d resets",
                 reads_done, lines_done, error_beats, interleaves, resets_seen);
        $display("axi_rd: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  end

endmodule
