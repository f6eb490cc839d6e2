// Miss unit testbench

module tb_af_icache_miss;
  import tb_icache_pkg::*;

  logic         clk = 0;
  logic         rst_n = 0;
  logic         rs_valid = 0;
  logic         rs_flush = 0;
  logic [  1:0] rs_flush_kind = 0;
  logic         mq_req_valid = 0;
  logic         mq_req_ready;
  logic [ 33:0] mq_req_line = 0;
  logic         mq_req_prefetch = 0;
  logic [  1:0] mq_req_priv = 3;
  logic [  2:0] mq_req_id;
  logic         mq_done_valid;
  logic [  2:0] mq_done_id;
  logic         mq_done_err;
  logic         mq_fill_valid;
  logic         mq_fill_ready = 0;
  logic [  2:0] mq_fill_id;
  logic [ 33:0] mq_fill_line;
  logic         mq_fill_half;
  logic [255:0] mq_fill_data;
  logic         mq_fill_wait4;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  2:0] m_axi_arid;
  logic [ 39:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  2:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;

  always #5 clk = ~clk;

  af_icache_miss u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rs_valid       (rs_valid),
      .rs_flush       (rs_flush),
      .rs_flush_kind  (rs_flush_kind),
      .mq_req_valid   (mq_req_valid),
      .mq_req_ready   (mq_req_ready),
      .mq_req_line    (mq_req_line),
      .mq_req_prefetch(mq_req_prefetch),
      .mq_req_priv    (mq_req_priv),
      .mq_req_id      (mq_req_id),
      .mq_done_valid  (mq_done_valid),
      .mq_done_id     (mq_done_id),
      .mq_done_err    (mq_done_err),
      .mq_fill_valid  (mq_fill_valid),
      .mq_fill_ready  (mq_fill_ready),
      .mq_fill_id     (mq_fill_id),
      .mq_fill_line   (mq_fill_line),
      .mq_fill_half   (mq_fill_half),
      .mq_fill_data   (mq_fill_data),
      .mq_fill_wait4  (mq_fill_wait4),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  tb_axi_l2 u_l2 (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  // Reference state of the eight MSHRs
  bit     m_busy        [8];
  bit     m_barred      [8];
  longint m_line        [8];
  int     m_written     [8];
  bit     m_fails       [8];
  longint m_since       [8];

  int     errors = 0;
  longint cycle = 0;
  int     requests = 0;
  int     joins = 0;
  int     dones = 0;
  int     done_errs = 0;
  int     bars = 0;
  int     fills = 0;
  int     fill_pct = 60;
  bit     fence_now = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR %0t cycle %0d: %s", $time, cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int i = 0; i < 8; i++) m_busy[i] = 0;
    end else begin
      int match;
      int free_count;
      match = -1;
      free_count = 0;
      for (int i = 0; i < 8; i++) begin
        if (m_busy[i] && !m_barred[i] && m_line[i] == longint'(mq_req_line)) match = i;
        if (!m_busy[i]) free_count++;
      end

      // Fills carry the line's bytes and come only from live MSHRs
      if (mq_fill_valid && mq_fill_ready) begin
        int id;
        id = int'(mq_fill_id);
        fills++;
        if (!m_busy[id] || m_barred[id])
          fail($sformatf("fill from MSHR %0d, busy %b barred %b", id, m_busy[id], m_barred[id]));
        if (m_fails[id]) fail($sformatf("fill from MSHR %0d whose line fails", id));
        if (longint'(mq_fill_line) != m_line[id]) fail("fill names the wrong line");
        if (mq_fill_data != block_data(m_line[id], int'(mq_fill_half), 0))
          fail($sformatf("fill data of MSHR %0d half %0d", id, mq_fill_half));
        if (m_written[id][int'(mq_fill_half)]) fail("half written twice");
        m_written[id][int'(mq_fill_half)] = 1;
      end

      // Completion
      if (mq_done_valid) begin
        int id;
        id = int'(mq_done_id);
        dones++;
        if (!m_busy[id]) fail($sformatf("done for free MSHR %0d", id));
        if (m_barred[id]) begin
          if (mq_done_err) fail("barred MSHR done with error");
        end else if (m_fails[id]) begin
          if (!mq_done_err) fail("failing burst done without error");
          done_errs++;
        end else if (m_written[id] != 3) begin
          fail($sformatf("MSHR %0d done with halves %b written", id, 2'(m_written[id])));
        end
        m_busy[id] = 0;
      end

      // Requests
      if (mq_req_valid && !mq_req_ready && (match >= 0 || free_count > 0))
        fail("request refused with the line held or an MSHR free");
      if (mq_req_valid && mq_req_ready) begin
        int id;
        id = int'(mq_req_id);
        requests++;
        if (match >= 0) begin
          joins++;
          if (id != match) fail($sformatf("request joined MSHR %0d, line held by %0d", id, match));
          // A join in the done cycle is answered by a second done pulse
          if (mq_done_valid && int'(mq_done_id) == id) m_busy[id] = 1;
        end else begin
          if (m_busy[id]) fail($sformatf("request allocated busy MSHR %0d", id));
          m_busy[id] = 1;
          m_barred[id] = 0;
          m_line[id] = longint'(mq_req_line);
          m_written[id] = 0;
          m_fails[id] = line_fails(longint'(mq_req_line));
          m_since[id] = cycle;
        end
      end

      if (rs_valid && rs_flush && rs_flush_kind == 2'd1) begin
        bars++;
        for (int i = 0; i < 8; i++) if (m_busy[i]) m_barred[i] = 1;
      end

      for (int i = 0; i < 8; i++)
      if (m_busy[i] && cycle - m_since[i] > 3000) begin
        fail($sformatf("MSHR %0d busy for 3000 cycles", i));
        m_since[i] = cycle;
      end
    end
  end

  task automatic step();
    @(negedge clk);
  endtask

  initial begin
    int unsigned seed;
    int passed;
    int failed;
    longint lines[32];
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    rng_seed(seed);
    passed = 0;
    failed = 0;
    $display("tb_af_icache_miss: seed %0d", seed);
    for (int k = 0; k < 32; k++) begin
      lines[k] = longint'(34'h2_0000_0000) + k * 37;
      if (k % 9 == 4) set_error(lines[k], (k % 2 != 0) ? 2'b10 : 2'b11, 4'(1 << (k % 4)), 0);
    end

    for (int phase = 0; phase < 4; phase++) begin
      int start_errors;
      start_errors = errors + u_l2.errors;
      u_l2.lat_min = phase == 1 ? 40 : 1;
      u_l2.lat_max = phase == 1 ? 80 : 30;
      u_l2.ar_ready_pct = phase == 2 ? 30 : 90;
      fill_pct = phase == 3 ? 15 : 70;
      rst_n = 0;
      repeat (3) step();
      rst_n = 1;
      for (int n = 0; n < 6000; n++) begin
        if (!mq_req_valid || mq_req_ready || chance(10)) begin
          mq_req_valid = chance(40);
          mq_req_line = 34'(lines[urange(0, phase==1?11 : 31)]);
          mq_req_prefetch = chance(50);
          mq_req_priv = 2'(urange(0, 3));
        end
        mq_fill_ready = mq_fill_wait4 || chance(fill_pct);
        rs_valid = chance(1);
        rs_flush = chance(50);
        rs_flush_kind = chance(50) ? 2'd1 : 2'd0;
        if (n % 1500 == 700) begin
          // Reset in the middle of traffic
          rst_n = 0;
          step();
          rst_n = 1;
        end
        step();
      end
      mq_req_valid = 0;
      rs_valid = 0;
      for (int n = 0; n < 3000; n++) begin
        mq_fill_ready = mq_fill_wait4 || chance(fill_pct);
        step();
      end
      for (int i = 0; i < 8; i++) if (m_busy[i]) fail($sformatf("MSHR %0d still busy", i));
      if (errors + u_l2.errors == start_errors) passed++;
      else failed++;
      $display(
          "after phase %0d: %0d requests, %0d joins, %0d fills, %0d done, %0d done with error, %0d FENCE.I, max %0d outstanding",
          phase, requests, joins, fills, dones, done_errs, bars, u_l2.max_out);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_af_icache_miss failed");
    $finish;
  end

endmodule
