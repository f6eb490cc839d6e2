// Instruction cache override smoke test

module tb_icache_smoke;
  import tb_icache_pkg::*;

  parameter int ITLB_LATENCY = 1;

  localparam int WATCHDOG = 3000;
  localparam int ROUNDS = 200;

  typedef struct packed {
    logic [38:0] pc;
    logic [5:0]  idx;
    logic        tail;
  } access_t;

  logic         clk = 0;
  logic         rst_n = 0;
  logic         bpu_ovr_valid = 0;
  logic [5:0]   bpu_ovr_idx = 0;
  logic         fetch_ic_valid = 0;
  logic         ic_fetch_ready;
  logic [38:0]  fetch_ic_pc = 0;
  logic [5:0]   fetch_ic_ftq_idx = 0;
  logic         fetch_ic_tail = 0;
  logic         ic_pf_take;
  logic         ic_pd_valid;
  logic         pd_ic_ready = 1;
  logic [255:0] ic_pd_data;
  logic [38:0]  ic_pd_pc;
  logic [3:0]   ic_pd_start_off;
  logic [3:0]   ic_pd_end_off;
  logic [5:0]   ic_pd_ftq_idx;
  logic         ic_pd_tail;
  logic         ic_pd_first;
  logic [1:0]   ic_pd_fault;
  logic [2:0]   ic_pd_way;
  logic         ic_uc_inv_valid;
  logic [5:0]   ic_uc_inv_set;
  logic [2:0]   ic_uc_inv_way;
  logic         itlb_req_valid;
  logic [26:0]  itlb_req_vpn;
  logic [1:0]   itlb_req_priv;
  logic         itlb_resp_valid;
  logic [1:0]   itlb_resp_status;
  logic [27:0]  itlb_resp_ppn;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [2:0]   m_axi_arid;
  logic [39:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic         m_axi_arlock;
  logic [3:0]   m_axi_arcache;
  logic [2:0]   m_axi_arprot;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [2:0]   m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0]   m_axi_rresp;
  logic         m_axi_rlast;

  always #5 clk = ~clk;

  af_icache #(
      .ITLB_LATENCY(ITLB_LATENCY)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rs_valid          (1'b0),
      .rs_flush          (1'b0),
      .rs_flush_kind     (2'd0),
      .bpu_ovr_valid     (bpu_ovr_valid),
      .bpu_ovr_idx       (bpu_ovr_idx),
      .ctrl_pf_dis       (1'b1),
      .cur_priv          (2'd3),
      .fetch_ic_valid    (fetch_ic_valid),
      .ic_fetch_ready    (ic_fetch_ready),
      .fetch_ic_pc       (fetch_ic_pc),
      .fetch_ic_start_off(fetch_ic_pc[4:1]),
      .fetch_ic_end_off  (fetch_ic_tail ? 4'd0 : 4'd15),
      .fetch_ic_ftq_idx  (fetch_ic_ftq_idx),
      .fetch_ic_tail     (fetch_ic_tail),
      .fetch_ic_first    (1'b0),
      .fetch_ic_kill     (1'b0),
      .ftq_pf_valid      (1'b0),
      .ftq_pf_idx        (6'd0),
      .ftq_pf_pc         (39'd0),
      .ic_pf_take        (ic_pf_take),
      .ic_pd_valid       (ic_pd_valid),
      .pd_ic_ready       (pd_ic_ready),
      .ic_pd_data        (ic_pd_data),
      .ic_pd_pc          (ic_pd_pc),
      .ic_pd_start_off   (ic_pd_start_off),
      .ic_pd_end_off     (ic_pd_end_off),
      .ic_pd_ftq_idx     (ic_pd_ftq_idx),
      .ic_pd_tail        (ic_pd_tail),
      .ic_pd_first       (ic_pd_first),
      .ic_pd_fault       (ic_pd_fault),
      .ic_pd_way         (ic_pd_way),
      .ic_uc_inv_valid   (ic_uc_inv_valid),
      .ic_uc_inv_set     (ic_uc_inv_set),
      .ic_uc_inv_way     (ic_uc_inv_way),
      .itlb_req_valid    (itlb_req_valid),
      .itlb_req_vpn      (itlb_req_vpn),
      .itlb_req_priv     (itlb_req_priv),
      .itlb_resp_valid   (itlb_resp_valid),
      .itlb_resp_status  (itlb_resp_status),
      .itlb_resp_ppn     (itlb_resp_ppn),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast)
  );

  tb_itlb #(
      .LATENCY(ITLB_LATENCY)
  ) u_itlb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (itlb_req_valid),
      .req_vpn    (itlb_req_vpn),
      .req_priv   (itlb_req_priv),
      .resp_valid (itlb_resp_valid),
      .resp_status(itlb_resp_status),
      .resp_ppn   (itlb_resp_ppn)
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

  int      errors = 0;
  int      accepted = 0;
  int      delivered = 0;
  int      dropped = 0;
  int      overrides = 0;
  int      lagging = 0;
  longint  cycle = 0;
  longint  last_progress = 0;
  access_t exp_q[$];
  access_t src_q[$];
  logic [5:0] next_idx = 0;
  bit      fetch_taken = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR %0t cycle %0d: %s", $time, cycle, msg);
  endfunction

  function automatic logic [38:0] make_pc(input int page, input int set, input int half);
    return {27'(27'h00_3000 + page * 5), 6'(set), 1'(half), 5'd0};
  endfunction

  // Check a delivered block against the oldest accepted access
  function automatic void check_delivery();
    access_t     a;
    longint      ppn;
    logic [33:0] line;
    if (exp_q.size() == 0) begin
      fail($sformatf("block %h idx %0d delivered with nothing expected", ic_pd_pc, ic_pd_ftq_idx));
      return;
    end
    a = exp_q.pop_front();
    delivered++;
    void'(translate(longint'(a.pc[38:12]), ppn));
    line = {28'(ppn), a.pc[11:6]};
    if (ic_pd_pc != a.pc || ic_pd_ftq_idx != a.idx || ic_pd_tail != a.tail)
      fail($sformatf("delivered pc %h idx %0d tail %b, expected pc %h idx %0d tail %b", ic_pd_pc,
                     ic_pd_ftq_idx, ic_pd_tail, a.pc, a.idx, a.tail));
    else if (ic_pd_fault != 0 || ic_pd_data != block_data(longint'(line), int'(a.pc[5]), 0))
      fail($sformatf("wrong data or fault %0d for pc %h", ic_pd_fault, a.pc));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (ic_pd_valid && pd_ic_ready) begin
        check_delivery();
        last_progress <= cycle;
      end
      if (fetch_ic_valid && ic_fetch_ready) begin
        fetch_taken <= 1'b1;
        exp_q.push_back({fetch_ic_pc, fetch_ic_ftq_idx, fetch_ic_tail});
        accepted++;
        last_progress <= cycle;
      end
      if (cycle - last_progress > WATCHDOG && (exp_q.size() != 0 || src_q.size() != 0)) begin
        fail("watchdog: no progress");
        $fatal(1, "tb_icache_smoke hung");
      end
    end
  end

  task automatic step();
    @(negedge clk);
    bpu_ovr_valid = 0;
    if (fetch_taken) begin
      fetch_ic_valid = 0;
      fetch_taken = 0;
    end
    if (!fetch_ic_valid && src_q.size() != 0 && chance(85)) begin
      access_t a;
      a = src_q.pop_front();
      fetch_ic_valid = 1;
      fetch_ic_pc = a.pc;
      fetch_ic_ftq_idx = a.idx;
      fetch_ic_tail = a.tail;
    end
    pd_ic_ready = chance(70);
  endtask

  // Queue accesses with increasing FTQ indexes, wrapping through 63
  task automatic push_run(input int count, input int page, input bit cold);
    for (int k = 0; k < count; k++) begin
      access_t a;
      a.pc  = make_pc(page, cold ? urange(0, 63) : urange(0, 7), urange(0, 1));
      a.idx = next_idx;
      a.tail = 0;
      next_idx++;
      src_q.push_back(a);
    end
  endtask

  // Entry i lies within 32 entries before index o
  function automatic bit near(input logic [5:0] i, input logic [5:0] o);
    return 6'(o - i) <= 6'd31;
  endfunction

  // Every access in flight other than a lagging tail lies within 32 entries
  // of the farthest override that can come next
  function automatic bit window_ok();
    logic [5:0] last;
    last = next_idx + 6'd2;
    foreach (exp_q[k]) if (!exp_q[k].tail && !near(exp_q[k].idx, last)) return 0;
    foreach (src_q[k]) if (!near(src_q[k].idx, last)) return 0;
    return !fetch_ic_valid || near(fetch_ic_ftq_idx, last);
  endfunction

  // Override the newest entry read by fetch or one not yet read, so that no
  // access in flight is younger. Fetch goes on at idx + 1.
  task automatic override_in_flight();
    logic [5:0] idx;
    idx = next_idx - 6'd1 + 6'(urange(0, 3));
    bpu_ovr_valid = 1;
    bpu_ovr_idx = idx;
    overrides++;
    next_idx = idx + 6'd1;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_seed(seed);
    for (int p = 0; p < 4; p++) page_ppn[longint'(27'h00_3000 + p * 5)] = longint'(28'h100 + p);
    u_itlb.miss_pct = 5;
    u_l2.lat_min = 2;
    u_l2.lat_max = 25;
    $display("tb_icache_smoke: seed %0d, ITLB latency %0d", seed, ITLB_LATENCY);

    repeat (4) @(negedge clk);
    rst_n = 1;

    // Warm eight sets of page 0 so that most accesses hit
    $display("warm page 0");
    for (int s = 0; s < 8; s++) begin
      access_t a;
      a.pc = make_pc(0, s, 0);
      a.tail = 0;
      a.idx = next_idx;
      next_idx++;
      src_q.push_back(a);
    end
    while (src_q.size() != 0 || exp_q.size() != 0) step();

    // Overrides on hits and on misses, at every depth of the pipeline
    $display("override rounds");
    for (int r = 0; r < ROUNDS; r++) begin
      while (src_q.size() > 4 || exp_q.size() > 8) step();

      // Leave a tail waiting on a slow refill after its entry's block has
      // gone, then skip entries served by the micro-op cache, so that the
      // override lies more than 32 entries past the tail's entry
      if (r % 10 == 9) begin
        access_t head;
        access_t tail;
        while (src_q.size() != 0 || exp_q.size() != 0 || fetch_ic_valid) step();
        head.pc = make_pc(urange(1, 3), urange(8, 62), 1);
        head.idx = next_idx;
        head.tail = 0;
        next_idx++;
        src_q.push_back(head);
        while (src_q.size() != 0 || exp_q.size() != 0 || fetch_ic_valid) step();
        u_l2.lat_min = 150;
        u_l2.lat_max = 200;
        tail = head;
        tail.pc = head.pc + 39'd32;
        tail.tail = 1;
        src_q.push_back(head);
        src_q.push_back(tail);
        while (src_q.size() != 0 || fetch_ic_valid || (exp_q.size() != 0 && !exp_q[0].tail))
          step();
        u_l2.lat_min = 2;
        u_l2.lat_max = 25;
        if (exp_q.size() != 0) lagging++;
        next_idx += 6'(urange(33, 40));
      end

      push_run(urange(2, 10), r % 4 == 3 ? urange(1, 3) : 0, r % 4 == 3);
      repeat (urange(0, 8)) step();
      while (!window_ok()) step();
      step();
      override_in_flight();
      if (r % 50 == 49) $display("  %0d rounds, %0d delivered, %0d in flight", r + 1, delivered,
                                  exp_q.size());
    end
    while (src_q.size() != 0 || exp_q.size() != 0 || fetch_ic_valid) step();
    repeat (50) step();
    if (ic_pd_valid) fail("block left over after the last access");

    // Every accepted access must be delivered, none dropped by an override
    dropped = accepted - delivered;
    if (dropped != 0) fail($sformatf("%0d accepted accesses never delivered", dropped));
    $display("%0d overrides with a tail more than 32 entries behind", lagging);
    $display("%0d delivered, %0d dropped, %0d overrides, %0d errors", delivered, dropped,
             overrides, errors + u_l2.errors + u_itlb.errors);
    if (errors + u_l2.errors + u_itlb.errors != 0 || delivered == 0 || lagging == 0)
      $fatal(1, "tb_icache_smoke failed");
    $display("tb_icache_smoke passed");
    $finish;
  end

endmodule
