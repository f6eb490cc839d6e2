// Instruction cache unit testbench

module tb_af_icache;
  import tb_icache_pkg::*;

  parameter int ITLB_LATENCY = 1;

  localparam int WATCHDOG = 4000;
  localparam int NUM_PAGES = 48;
  localparam int POOL_PAGES = 16;
  localparam int PAGE_PF = 16;
  localparam int PAGE_AF = 17;
  localparam int PAGE_SLVERR = 18;
  localparam int PAGE_DECERR = 19;
  localparam int PAGE_DIRECTED = 20;
  localparam int PAGE_UNMAPPED = 47;

  typedef struct packed {
    logic [38:0] pc;
    logic [3:0]  start_off;
    logic [3:0]  end_off;
    logic [5:0]  idx;
    logic        tail;
    logic        first;
  } access_t;

  typedef struct packed {
    access_t      acc;
    logic [1:0]   fault;
    logic [255:0] data;
    logic [33:0]  line;
    longint       accept_cycle;
  } expect_t;

  typedef struct packed {
    logic [38:0] pc;
    logic [5:0]  idx;
  } prefetch_t;

  // DUT ports
  logic         clk = 0;
  logic         rst_n = 0;
  logic         rs_valid = 0;
  logic         rs_flush = 0;
  logic [  1:0] rs_flush_kind = 0;
  logic         bpu_ovr_valid = 0;
  logic [  5:0] bpu_ovr_idx = 0;
  logic         ctrl_pf_dis = 0;
  logic [  1:0] cur_priv = 2'd3;
  logic         fetch_ic_valid = 0;
  logic         ic_fetch_ready;
  logic [ 38:0] fetch_ic_pc = 0;
  logic [  3:0] fetch_ic_start_off = 0;
  logic [  3:0] fetch_ic_end_off = 0;
  logic [  5:0] fetch_ic_ftq_idx = 0;
  logic         fetch_ic_tail = 0;
  logic         fetch_ic_first = 0;
  logic         fetch_ic_kill = 0;
  logic         ftq_pf_valid = 0;
  logic [  5:0] ftq_pf_idx = 0;
  logic [ 38:0] ftq_pf_pc = 0;
  logic         ic_pf_take;
  logic         ic_pd_valid;
  logic         pd_ic_ready = 1;
  logic [255:0] ic_pd_data;
  logic [ 38:0] ic_pd_pc;
  logic [  3:0] ic_pd_start_off;
  logic [  3:0] ic_pd_end_off;
  logic [  5:0] ic_pd_ftq_idx;
  logic         ic_pd_tail;
  logic         ic_pd_first;
  logic [  1:0] ic_pd_fault;
  logic [  2:0] ic_pd_way;
  logic         ic_uc_inv_valid;
  logic [  5:0] ic_uc_inv_set;
  logic [  2:0] ic_uc_inv_way;
  logic         itlb_req_valid;
  logic [ 26:0] itlb_req_vpn;
  logic [  1:0] itlb_req_priv;
  logic         itlb_resp_valid;
  logic [  1:0] itlb_resp_status;
  logic [ 27:0] itlb_resp_ppn;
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

  af_icache #(
      .ITLB_LATENCY(ITLB_LATENCY)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rs_valid          (rs_valid),
      .rs_flush          (rs_flush),
      .rs_flush_kind     (rs_flush_kind),
      .bpu_ovr_valid     (bpu_ovr_valid),
      .bpu_ovr_idx       (bpu_ovr_idx),
      .ctrl_pf_dis       (ctrl_pf_dis),
      .cur_priv          (cur_priv),
      .fetch_ic_valid    (fetch_ic_valid),
      .ic_fetch_ready    (ic_fetch_ready),
      .fetch_ic_pc       (fetch_ic_pc),
      .fetch_ic_start_off(fetch_ic_start_off),
      .fetch_ic_end_off  (fetch_ic_end_off),
      .fetch_ic_ftq_idx  (fetch_ic_ftq_idx),
      .fetch_ic_tail     (fetch_ic_tail),
      .fetch_ic_first    (fetch_ic_first),
      .fetch_ic_kill     (fetch_ic_kill),
      .ftq_pf_valid      (ftq_pf_valid),
      .ftq_pf_idx        (ftq_pf_idx),
      .ftq_pf_pc         (ftq_pf_pc),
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

  // Testbench state
  int              errors = 0;
  int              passed = 0;
  int              failed = 0;
  string           failed_names = "";
  longint          cycle = 0;
  longint          last_progress = 0;
  bit              wd_fired = 0;
  expect_t         exp_q               [ $];
  access_t         src_q               [ $];
  prefetch_t       pf_q                [ $];
  prefetch_t       pf_log              [ $];
  int              lookups             [longint];
  bit              fetch_taken = 0;
  bit              pf_taken = 0;
  int              fetch_pct = 80;
  int              pd_ready_pct = 80;
  int              pf_pct = 70;
  logic      [5:0] next_idx = 0;
  logic      [5:0] next_pf_idx = 0;
  bit              rs_check_ready = 0;
  int              restarts = 0;
  int              kills = 0;
  bit              window_watch = 0;
  bit              fill_watch = 0;
  bit              offer_new = 1;
  int              offer_age = 0;
  int              held_writes = 0;
  longint          window_closed_at = -1;
  longint          first_done_at = -1;
  int              delivered = 0;
  int              accepted = 0;
  int              faults_seen = 0;
  int              last_latency = 0;
  int              first_latency = 0;
  access_t         last_acc;
  logic      [2:0] last_way = 0;
  int              notices             [64];
  int              notice_total = 0;
  logic      [5:0] last_notice_set = 0;
  logic      [2:0] last_notice_way = 0;
  int              line_requests       [longint];
  int              line_bursts         [longint];
  int              bursts_checked = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR %0t cycle %0d: %s", $time, cycle, msg);
  endfunction

  function automatic int total_errors();
    return errors + u_l2.errors + u_itlb.errors;
  endfunction

  // Address map of the test pages
  function automatic longint vpn_of(input int page);
    return 64'h2000 + longint'(page * 3);
  endfunction

  function automatic longint ppn_of(input int page);
    return 64'h8000 + longint'((page * 17) % 101);
  endfunction

  function automatic logic [38:0] make_pc(input int page, input int set, input int half,
                                          input int off);
    return {27'(vpn_of(page)), 6'(set), 1'(half), 4'(off), 1'b0};
  endfunction

  function automatic longint pa_line_of(input int page, input int set);
    return (ppn_of(page) << 6) | longint'(set);
  endfunction

  function automatic void build_tables();
    for (int p = 0; p < NUM_PAGES; p++) begin
      if (p != PAGE_UNMAPPED) page_ppn[vpn_of(p)] = ppn_of(p);
    end
    page_fault[vpn_of(PAGE_PF)]   = 1;
    access_fault[vpn_of(PAGE_AF)] = 1;
    for (int s = 0; s < 64; s++) begin
      set_error(pa_line_of(PAGE_SLVERR, s), 2'b10, s[0] ? 4'b1111 : 4'(1 << (s % 4)), 0);
      set_error(pa_line_of(PAGE_DECERR, s), 2'b11, s[0] ? 4'b1111 : 4'(1 << (s % 4)), 0);
    end
  endfunction

  // Count a request for the translated line of a PC
  function automatic void note_request(input logic [38:0] pc);
    longint ppn;
    longint line;
    if (translate(longint'(pc[38:12]), ppn) != 0) return;
    line = (ppn << 6) | longint'(pc[11:6]);
    line_requests[line] = (line_requests.exists(line) ? line_requests[line] : 0) + 1;
  endfunction

  // Match a burst against the requests for its line since the last reset
  function automatic void check_burst(input logic [39:0] addr);
    longint line;
    int requests;
    line = longint'(addr[39:6]);
    requests = line_requests.exists(line) ? line_requests[line] : 0;
    line_bursts[line] = (line_bursts.exists(line) ? line_bursts[line] : 0) + 1;
    bursts_checked++;
    if (requests == 0)
      fail($sformatf("AR for line %h, which no access or prefetch entry asked for since reset",
                     line));
    else if (line_bursts[line] > requests)
      fail($sformatf("AR %0d for line %h, but only %0d accesses and prefetch entries asked for it",
                     line_bursts[line], line, requests));
  endfunction

  // Expected block from the memory model and the translation table
  function automatic expect_t expect_of(input access_t acc);
    expect_t e;
    longint  ppn;
    int      status;
    e.acc = acc;
    e.fault = 2'd0;
    e.data = '0;
    e.accept_cycle = cycle;
    status = translate(longint'(acc.pc[38:12]), ppn);
    e.line = {28'(ppn), acc.pc[11:6]};
    if (status != 0) begin
      e.fault = 2'(status);
    end else if (line_fails(longint'(e.line))) begin
      e.fault = 2'd3;
    end else begin
      e.data = block_data(longint'(e.line), int'(acc.pc[5]), version_of(longint'(e.line)));
    end
    return e;
  endfunction

  // Compare one delivered block with the oldest accepted access
  function automatic void check_delivery();
    expect_t e;
    if (exp_q.size() == 0) begin
      fail($sformatf("block delivered with no access outstanding (pc %h)", ic_pd_pc));
      return;
    end
    e = exp_q.pop_front();
    delivered++;
    last_latency = int'(cycle - e.accept_cycle);
    if (e.acc.first && !e.acc.tail) first_latency = last_latency;
    last_way = ic_pd_way;
    if (ic_pd_pc != e.acc.pc || ic_pd_start_off != e.acc.start_off
        || ic_pd_end_off != e.acc.end_off || ic_pd_ftq_idx != e.acc.idx
        || ic_pd_tail != e.acc.tail || ic_pd_first != e.acc.first)
      fail($sformatf(
           "fields: pc %h so %0d eo %0d idx %0d tail %b first %b, expected pc %h so %0d eo %0d idx %0d tail %b first %b",
           ic_pd_pc,
           ic_pd_start_off,
           ic_pd_end_off,
           ic_pd_ftq_idx,
           ic_pd_tail,
           ic_pd_first,
           e.acc.pc,
           e.acc.start_off,
           e.acc.end_off,
           e.acc.idx,
           e.acc.tail,
           e.acc.first
           ));
    if (ic_pd_fault != e.fault)
      fail($sformatf(
           "fault %0d, expected %0d (pc %h line %h)", ic_pd_fault, e.fault, e.acc.pc, e.line));
    if (ic_pd_data != e.data)
      fail($sformatf(
           "data mismatch (pc %h line %h fault %0d)\n  seen     %h\n  expected %h",
           e.acc.pc,
           e.line,
           e.fault,
           ic_pd_data,
           e.data
           ));
    if (e.fault != 0) faults_seen++;
  endfunction

  // Monitor every handshake at the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (m_axi_arvalid) fail("ARVALID in reset");
      if (itlb_req_valid) fail("ITLB request in reset");
      if (ic_pd_valid) fail("ic_pd_valid in reset");
      if (ic_uc_inv_valid) fail("eviction notice in reset");
      exp_q.delete();
      fetch_taken <= 1'b0;
      pf_taken <= 1'b0;
      rs_check_ready <= 1'b0;
      last_progress <= cycle;
      for (int s = 0; s < 64; s++) notices[s] = 0;
      u_l2.clear_fills();
      line_requests.delete();
      line_bursts.delete();
      pf_log.delete();
      lookups.delete();
    end else begin
      if (rs_check_ready && !ic_fetch_ready) fail("ic_fetch_ready low in cycle 1 of a restart");
      rs_check_ready <= rs_valid;

      if (ic_pd_valid && pd_ic_ready) begin
        if (ic_pd_first) first_done_at = cycle;
        check_delivery();
        last_progress <= cycle;
      end

      // Watch the refill-priority window of the cache after a restart
      if (window_watch && window_closed_at < 0 && !u_dut.first_window_reg)
        window_closed_at = cycle;

      // Time every refill half on offer: it must be written by the fifth cycle
      if (fill_watch && u_dut.mq_fill_valid) begin
        offer_age = offer_new ? 1 : offer_age + 1;
        if (u_dut.mq_fill_ready) begin
          if (u_dut.r_hold && u_dut.r_par_reg == u_dut.mq_fill_half) held_writes++;
        end else if (offer_age == 5) begin
          fail($sformatf(
               "half %0d of line %h not written in the fifth cycle of its offer",
               u_dut.mq_fill_half,
               u_dut.mq_fill_line
               ));
        end
      end
      offer_new = !u_dut.mq_fill_valid || u_dut.mq_fill_ready;

      if (fetch_ic_valid && ic_fetch_ready) begin
        exp_q.push_back(expect_of(
                        {
                          fetch_ic_pc,
                          fetch_ic_start_off,
                          fetch_ic_end_off,
                          fetch_ic_ftq_idx,
                          fetch_ic_tail,
                          fetch_ic_first
                        }
                        ));
        note_request(fetch_ic_pc);
        fetch_taken <= 1'b1;
        accepted++;
        last_progress <= cycle;
      end

      if (ftq_pf_valid && ic_pf_take) begin
        note_request(ftq_pf_pc);
        pf_log.push_back({ftq_pf_pc, ftq_pf_idx});
        pf_taken <= 1'b1;
      end

      if (m_axi_arvalid && m_axi_arready) check_burst(m_axi_araddr);

      if (itlb_req_valid)
        lookups[longint'(itlb_req_vpn)] = (lookups.exists(longint'(itlb_req_vpn)) ?
                                           lookups[longint'(itlb_req_vpn)] : 0) + 1;

      if (ic_uc_inv_valid) begin
        notices[ic_uc_inv_set]++;
        notice_total++;
        last_notice_set = ic_uc_inv_set;
        last_notice_way = ic_uc_inv_way;
        if (notices[ic_uc_inv_set] > u_l2.fills_ub[ic_uc_inv_set] - 1)
          fail($sformatf(
               "eviction notice for set %0d way %0d, but only %0d refills reached it",
               ic_uc_inv_set,
               ic_uc_inv_way,
               u_l2.fills_ub[ic_uc_inv_set]
               ));
      end

      // A kill drops the first entry's accesses, the one presented with it too
      if (fetch_ic_kill) begin
        expect_t kept[$];
        kept.delete();
        foreach (exp_q[k]) if (!exp_q[k].acc.first) kept.push_back(exp_q[k]);
        exp_q = kept;
        kills++;
      end

      if (rs_valid) begin
        exp_q.delete();
        restarts++;
        if (rs_flush && rs_flush_kind == 2'd1) begin
          for (int s = 0; s < 64; s++) notices[s] = 0;
          u_l2.clear_fills();
        end
      end

      if (!wd_fired && (exp_q.size() != 0 || src_q.size() != 0 || fetch_ic_valid)
          && cycle - last_progress > longint'(WATCHDOG)) begin
        wd_fired = 1;
        fail(
            $sformatf(
            "watchdog: no progress for %0d cycles, %0d accesses outstanding", WATCHDOG, exp_q.size()
            ));
      end
    end
  end

  // Drive the fetch, prefetch and predecode sides between clock edges
  function automatic void drive_cycle();
    if (!rst_n) begin
      fetch_ic_valid = 0;
      ftq_pf_valid   = 0;
      return;
    end
    if (fetch_taken) begin
      fetch_ic_valid = 0;
      fetch_taken = 0;
    end
    if (!fetch_ic_valid && src_q.size() != 0 && (chance(fetch_pct) || src_q[0].first)) begin
      present(src_q.pop_front());
    end
    if (pf_taken) begin
      ftq_pf_valid = 0;
      pf_taken = 0;
    end
    if (!ftq_pf_valid && pf_q.size() != 0 && chance(pf_pct)) begin
      prefetch_t p;
      p = pf_q.pop_front();
      ftq_pf_valid = 1;
      ftq_pf_pc = p.pc;
      ftq_pf_idx = p.idx;
    end
    pd_ic_ready = chance(pd_ready_pct);
  endfunction

  function automatic void present(input access_t acc);
    fetch_ic_valid = 1;
    fetch_ic_pc = acc.pc;
    fetch_ic_start_off = acc.start_off;
    fetch_ic_end_off = acc.end_off;
    fetch_ic_ftq_idx = acc.idx;
    fetch_ic_tail = acc.tail;
    fetch_ic_first = acc.first;
  endfunction

  task automatic step();
    @(negedge clk);
    drive_cycle();
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) step();
  endtask

  // Queue a demand access and, for a block that ends at offset 15, sometimes its tail
  function automatic access_t new_access(input logic [38:0] pc, input int end_off, input bit first);
    access_t a;
    a.pc = pc;
    a.start_off = pc[4:1];
    a.end_off = 4'(end_off);
    a.idx = next_idx;
    a.tail = 0;
    a.first = first;
    next_idx++;
    return a;
  endfunction

  function automatic void push_demand(input logic [38:0] pc, input bit first, input bit allow_tail);
    access_t a;
    a = new_access(pc, urange(int'(pc[4:1]), 15), first);
    if (allow_tail && chance(30)) a.end_off = 4'd15;
    src_q.push_back(a);
    if (allow_tail && a.end_off == 15 && chance(40)) begin
      access_t t;
      t = a;
      t.pc = {pc[38:5] + 34'd1, 5'd0};
      t.start_off = 0;
      t.end_off = 0;
      t.tail = 1;
      src_q.push_back(t);
    end
  endfunction

  function automatic void push_prefetch(input logic [38:0] pc);
    prefetch_t p;
    p.pc  = pc;
    p.idx = next_pf_idx;
    next_pf_idx++;
    pf_q.push_back(p);
  endfunction

  // Wait until every access is delivered and the L2 is idle
  task automatic drain(input int limit = 20000);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit && quiet < 16 && !wd_fired; i++) begin
      step();
      if (src_q.size() == 0 && !fetch_ic_valid && exp_q.size() == 0 && pf_q.size() == 0
          && !ftq_pf_valid && u_l2.out_count == 0 && !m_axi_arvalid)
        quiet++;
      else quiet = 0;
    end
    if (quiet < 16 && !wd_fired) fail("drain did not finish");
  endtask

  task automatic wait_delivered(input int limit = 5000);
    for (int i = 0; i < limit && !wd_fired; i++) begin
      if (src_q.size() == 0 && !fetch_ic_valid && exp_q.size() == 0) return;
      step();
    end
    if (!wd_fired) fail("accesses not delivered in time");
  endtask

  task automatic wait_ar(input longint line, input int count, input int limit = 2000);
    for (int i = 0; i < limit && !wd_fired; i++) begin
      if (u_l2.ar_count_of(line) >= count) return;
      step();
    end
    fail($sformatf("no AR for line %h", line));
  endtask

  task automatic wait_burst_done(input longint line, input int count, input int limit = 2000);
    for (int i = 0; i < limit && !wd_fired; i++) begin
      if (u_l2.done_count_of(line) >= count) return;
      step();
    end
    fail($sformatf("burst for line %h did not finish", line));
  endtask

  // Reset the DUT and both models, with an access in the first cycle after reset
  task automatic do_reset(input int cycles, input bit first_access, input logic [38:0] pc);
    step();
    rst_n = 0;
    rs_valid = 0;
    src_q.delete();
    pf_q.delete();
    fetch_ic_valid = 0;
    ftq_pf_valid   = 0;
    wait_cycles(cycles);
    rst_n = 1;
    wd_fired = 0;
    if (first_access) begin
      src_q.push_back(new_access(pc, 15, 1));
      present(src_q.pop_front());
    end
  endtask

  // Present a restart in cycle 0 and the first access of the new path in cycle 1
  task automatic restart(input int kind, input bit with_access, input logic [38:0] pc);
    step();
    rs_valid = 1;
    rs_flush = kind != 0;
    rs_flush_kind = kind == 2 ? 2'd1 : (kind == 3 ? 2'd2 : 2'd0);
    src_q.delete();
    pf_q.delete();
    ftq_pf_valid = 0;
    step();
    rs_valid = 0;
    rs_flush = 0;
    fetch_ic_valid = 0;
    fetch_taken = 0;
    if (with_access) begin
      push_demand(pc, 1, 1);
      present(src_q.pop_front());
      if (src_q.size() != 0) src_q[0].first = 1;
    end
  endtask

  // Kill the demand accesses in cycle 2 of the restart just presented, or in
  // cycle 3 when late, with the tail of the first access presented in cycle 2
  // when there is one
  task automatic kill_after_restart(input bit late = 0);
    step();
    if (late) step();
    fetch_ic_kill = 1;
    step();
    fetch_ic_kill = 0;
    fetch_ic_valid = 0;
    fetch_taken = 0;
    src_q.delete();
  endtask

  function automatic void set_knobs(input int fetch, input int pd, input int pf, input int lat_min,
                                    input int lat_max, input int ar_pct, input int r_pct,
                                    input int itlb_miss);
    fetch_pct = fetch;
    pd_ready_pct = pd;
    pf_pct = pf;
    u_l2.lat_min = lat_min;
    u_l2.lat_max = lat_max;
    u_l2.ar_ready_pct = ar_pct;
    u_l2.r_valid_pct = r_pct;
    u_l2.freeze = 0;
    u_itlb.miss_pct = itlb_miss;
  endfunction

  function automatic void expect_true(input bit cond, input string msg);
    if (!cond) fail(msg);
  endfunction

  // Directed cases
  task automatic case_hit_latency();
    logic [38:0] pc;
    pc = make_pc(PAGE_DIRECTED, 5, 0, 2);
    set_knobs(100, 100, 100, 4, 8, 100, 100, 0);
    do_reset(4, 1, pc);
    wait_delivered();
    wait_cycles(20);

    for (int pending = 0; pending < 2; pending++) begin
      if (pending == 1) begin
        // Leave full line buffers waiting to be written across the restart
        u_l2.freeze = 1;
        for (int s = 0; s < 4; s++) push_prefetch(make_pc(PAGE_DIRECTED + 1, 8 + s, 0, 0));
        for (int s = 0; s < 4; s++) wait_ar(pa_line_of(PAGE_DIRECTED + 1, 8 + s), 1);
        u_l2.freeze = 0;
        for (int s = 0; s < 4; s++) wait_burst_done(pa_line_of(PAGE_DIRECTED + 1, 8 + s), 1);
      end
      for (int half = 0; half < 2; half++) begin
        restart(half, 1, make_pc(PAGE_DIRECTED, 5, 0, 2));
        wait_delivered();
        if (ITLB_LATENCY == 1)
          expect_true(first_latency == 3, $sformatf(
                      "hit after restart (refills pending %0d) delivered %0d cycles after acceptance, expected 3",
                      pending,
                      first_latency
                      ));
        else
          $display(
              "  hit after restart with ITLB latency %0d: %0d cycles (not checked)",
              ITLB_LATENCY,
              first_latency
          );
        wait_cycles(10);
      end
    end
    drain();
  endtask

  task automatic case_eight_mshrs();
    set_knobs(100, 100, 100, 4, 8, 100, 100, 0);
    do_reset(4, 0, 0);
    u_l2.clear_stats();
    u_l2.freeze = 1;
    for (int s = 0; s < 11; s++) push_prefetch(make_pc(PAGE_DIRECTED + 2, s * 5, s % 2, 0));
    for (int s = 0; s < 3; s++) push_demand(make_pc(PAGE_DIRECTED + 3, s * 7, 0, 0), 0, 0);
    wait_cycles(300);
    expect_true(
        u_l2.out_count == 8, $sformatf(
        "%0d bursts outstanding with the L2 stalled, expected all eight MSHRs busy", u_l2.out_count
        ));
    expect_true(u_l2.ar_total == 8, $sformatf("%0d ARs issued with eight MSHRs busy", u_l2.ar_total
                ));
    u_l2.freeze = 0;
    wait_delivered();
    for (int s = 0; s < 11; s++) push_demand(make_pc(PAGE_DIRECTED + 2, s * 5, s % 2, 3), 0, 0);
    for (int s = 0; s < 3; s++) push_demand(make_pc(PAGE_DIRECTED + 3, s * 7, 1, 0), 0, 0);
    drain();
    $display("  max outstanding %0d, %0d ARs for 14 lines", u_l2.max_out, u_l2.ar_total);
  endtask

  task automatic case_merge_prefetch();
    longint line;
    set_knobs(100, 100, 100, 60, 60, 100, 100, 0);
    do_reset(4, 0, 0);
    u_l2.clear_stats();
    for (int k = 0; k < 4; k++) begin
      line = pa_line_of(PAGE_DIRECTED + 4, 10 + k);
      push_prefetch(make_pc(PAGE_DIRECTED + 4, 10 + k, 0, 0));
      wait_ar(line, 1);
      wait_cycles(k * 6);
      push_demand(make_pc(PAGE_DIRECTED + 4, 10 + k, k % 2, 4), 0, 0);
      wait_delivered();
      wait_cycles(10);
      expect_true(u_l2.ar_count_of(line) == 1, $sformatf(
                  "demand %0d cycles after the prefetch AR: %0d ARs for line %h, expected one",
                  k * 6,
                  u_l2.ar_count_of(
                      line
                  ),
                  line
                  ));
    end
    drain();
  endtask

  task automatic case_demand_errors();
    set_knobs(100, 90, 100, 2, 12, 80, 90, 0);
    do_reset(4, 0, 0);
    for (int s = 0; s < 16; s++) begin
      push_demand(make_pc(PAGE_SLVERR, s, s % 2, 1), 0, 0);
      push_demand(make_pc(PAGE_DECERR, s, s % 2, 0), 0, 0);
      push_demand(make_pc(PAGE_DIRECTED + 5, s, s % 2, 0), 0, 0);
    end
    drain();
    expect_true(faults_seen >= 32, $sformatf("only %0d faulting blocks seen", faults_seen));
    // Access faults and page faults from the ITLB, and an unmapped page
    for (int s = 0; s < 6; s++) begin
      push_demand(make_pc(PAGE_PF, s, 0, 0), 0, 0);
      push_demand(make_pc(PAGE_AF, s, 1, 0), 0, 0);
      push_demand(make_pc(PAGE_UNMAPPED, s, 0, 0), 0, 0);
    end
    drain();
  endtask

  task automatic case_prefetch_errors();
    longint line;
    set_knobs(100, 100, 100, 4, 10, 100, 100, 0);
    do_reset(4, 0, 0);
    u_l2.clear_stats();
    for (int k = 0; k < 4; k++) begin
      line = pa_line_of(PAGE_DIRECTED + 6, 20 + k);
      set_error(line, (k % 2 != 0) ? 2'b10 : 2'b11, 4'(1 << k), 1);
      push_prefetch(make_pc(PAGE_DIRECTED + 6, 20 + k, 0, 0));
      wait_burst_done(line, 1);
      wait_cycles(10);
      push_demand(make_pc(PAGE_DIRECTED + 6, 20 + k, k % 2, 0), 0, 0);
      wait_delivered();
      expect_true(u_l2.ar_count_of(line) == 2, $sformatf(
                  "%0d ARs for line %h after a failed prefetch and a demand, expected two",
                  u_l2.ar_count_of(
                      line
                  ),
                  line
                  ));
    end
    // A line that always fails: the prefetch is dropped and the demand sees the fault
    push_prefetch(make_pc(PAGE_SLVERR, 40, 0, 0));
    wait_burst_done(pa_line_of(PAGE_SLVERR, 40), 1);
    push_demand(make_pc(PAGE_SLVERR, 40, 1, 0), 0, 0);
    drain();
  endtask

  task automatic case_fencei_inflight();
    set_knobs(100, 100, 100, 30, 50, 100, 100, 0);
    do_reset(4, 0, 0);
    u_l2.clear_stats();
    for (int s = 0; s < 6; s++) push_demand(make_pc(PAGE_DIRECTED + 7, s, 0, 0), 0, 0);
    for (int s = 6; s < 9; s++) push_prefetch(make_pc(PAGE_DIRECTED + 7, s, 0, 0));
    wait_ar(pa_line_of(PAGE_DIRECTED + 7, 2), 1);
    for (int s = 0; s < 9; s++) bump_version(pa_line_of(PAGE_DIRECTED + 7, s));
    restart(2, 1, make_pc(PAGE_DIRECTED + 7, 0, 0, 0));
    for (int s = 1; s < 9; s++) push_demand(make_pc(PAGE_DIRECTED + 7, s, s % 2, 0), 0, 0);
    drain();
  endtask

  task automatic case_fencei_full_buffer();
    longint line;
    logic [38:0] hit_pc[2];
    set_knobs(100, 100, 100, 3, 6, 100, 100, 0);
    do_reset(4, 0, 0);
    hit_pc[0] = make_pc(PAGE_DIRECTED + 8, 1, 0, 0);
    hit_pc[1] = make_pc(PAGE_DIRECTED + 8, 1, 1, 0);
    for (int delay = 0; delay < 8; delay++) begin
      line = pa_line_of(PAGE_DIRECTED + 9, 30 + 2 * delay);
      // Warm one line and keep both parities busy with hits
      push_demand(hit_pc[0], 0, 0);
      push_demand(hit_pc[1], 0, 0);
      wait_delivered();
      u_l2.clear_stats();
      if (delay % 2 == 0) push_demand(make_pc(PAGE_DIRECTED + 9, 30 + 2 * delay, 0, 0), 0, 0);
      else push_prefetch(make_pc(PAGE_DIRECTED + 9, 30 + 2 * delay, 0, 0));
      for (int k = 0; k < 40; k++) push_demand(hit_pc[k%2], 0, 0);
      wait_burst_done(line, 1);
      wait_cycles(delay);
      // Change memory together with the FENCE.I
      bump_version(line);
      restart(2, 1, make_pc(PAGE_DIRECTED + 9, 30 + 2 * delay, 1, 0));
      push_demand(make_pc(PAGE_DIRECTED + 9, 30 + 2 * delay, 0, 0), 0, 0);
      wait_delivered();
      expect_true(u_l2.ar_count_of(line) == 2, $sformatf(
                  "FENCE.I %0d cycles after the last beat: %0d ARs for the line, expected two",
                  delay,
                  u_l2.ar_count_of(
                      line
                  )
                  ));
    end
    drain();
  endtask

  task automatic case_fencei_clear();
    int lines;
    set_knobs(100, 100, 100, 3, 10, 90, 100, 0);
    do_reset(4, 0, 0);
    lines = 24;
    for (int k = 0; k < lines; k++)
      push_demand(make_pc(PAGE_DIRECTED + 10 + k % 3, k, k % 2, 0), 0, 0);
    drain();
    u_l2.clear_stats();
    for (int k = 0; k < lines; k++)
      push_demand(make_pc(PAGE_DIRECTED + 10 + k % 3, k, 1 - k % 2, 0), 0, 0);
    drain();
    expect_true(u_l2.ar_total == 0, $sformatf(
                "%0d ARs for resident lines before FENCE.I", u_l2.ar_total));
    restart(2, 0, 0);
    u_l2.clear_stats();
    for (int k = 0; k < lines; k++)
      push_demand(make_pc(PAGE_DIRECTED + 10 + k % 3, k, k % 2, 0), 0, 0);
    drain();
    expect_true(u_l2.ar_total == lines, $sformatf(
                "%0d ARs after FENCE.I for %0d lines that were resident", u_l2.ar_total, lines));
  endtask

  task automatic case_redirect_refill();
    set_knobs(100, 80, 100, 10, 30, 90, 90, 0);
    do_reset(4, 0, 0);
    for (int r = 0; r < 8; r++) begin
      for (int s = 0; s < 4; s++)
      push_demand(make_pc(PAGE_DIRECTED + 13, 8 * r + s, s % 2, 0), 0, 1);
      wait_cycles(6 + r * 3);
      restart(r % 3 == 2 ? 1 : 0, 1, make_pc(PAGE_DIRECTED + 13, 8 * r + 1, 1, 3));
      for (int s = 0; s < 4; s++) push_demand(make_pc(PAGE_DIRECTED + 13, 8 * r + s, 0, 0), 0, 1);
      wait_delivered();
    end
    drain();
  endtask

  task automatic case_reset_mid_burst();
    logic [38:0] pc;
    set_knobs(100, 100, 100, 6, 20, 80, 90, 5);
    do_reset(4, 0, 0);
    for (int r = 0; r < 6; r++) begin
      for (int s = 0; s < 8; s++) push_demand(make_pc(PAGE_DIRECTED + 14, 8 * r + s, 0, 0), 0, 1);
      for (int s = 0; s < 4; s++) push_prefetch(make_pc(PAGE_DIRECTED + 15, 8 * r + s, 0, 0));
      for (int i = 0; i < 200 && u_l2.out_count < 2 + r % 3; i++) step();
      wait_cycles(r);
      pc = make_pc(PAGE_DIRECTED + 14, 8 * r, 1, 0);
      u_l2.clear_stats();
      do_reset(1 + r, 1, pc);
      wait_delivered();
      expect_true(u_l2.ar_count_of(pa_line_of(PAGE_DIRECTED + 14, 8 * r)) == 1, $sformatf(
                  "line fetched before reset: %0d ARs after reset, expected one",
                  u_l2.ar_count_of(
                      pa_line_of(PAGE_DIRECTED + 14, 8 * r)
                  )
                  ));
    end
    drain();
  endtask

  task automatic case_eviction_notice();
    int lines_way[8];
    int victim;
    int set;
    set = 17;
    set_knobs(100, 100, 100, 3, 6, 100, 100, 0);
    do_reset(4, 0, 0);
    for (int t = 0; t < 8; t++) begin
      push_demand(make_pc(PAGE_DIRECTED + t, set, 0, 0), 0, 0);
      wait_delivered();
      lines_way[t] = int'(last_way);
    end
    u_l2.clear_stats();
    for (int t = 0; t < 8; t++) push_demand(make_pc(PAGE_DIRECTED + t, set, 1, 0), 0, 0);
    drain();
    expect_true(u_l2.ar_total == 0, $sformatf(
                "%0d ARs for eight resident lines of one set", u_l2.ar_total));
    expect_true(notice_total == 0, $sformatf(
                "%0d eviction notices with no valid line evicted", notice_total));
    for (int a = 0; a < 8; a++)
      for (int b = a + 1; b < 8; b++)
        expect_true(lines_way[a] != lines_way[b], $sformatf(
                    "lines %0d and %0d of set %0d both report way %0d", a, b, set, lines_way[a]));
    push_demand(make_pc(PAGE_DIRECTED + 8, set, 0, 0), 0, 0);
    drain();
    expect_true(notice_total == 1, $sformatf("%0d eviction notices for one eviction", notice_total
                ));
    expect_true(last_notice_set == 6'(set), $sformatf(
                "notice names set %0d, expected %0d", last_notice_set, set));
    expect_true(last_way == last_notice_way, $sformatf(
                "new line delivered from way %0d, notice named way %0d", last_way, last_notice_way
                ));
    victim = -1;
    for (int t = 0; t < 8; t++) if (lines_way[t] == int'(last_notice_way)) victim = t;
    if (victim >= 0) begin
      u_l2.clear_stats();
      push_demand(make_pc(PAGE_DIRECTED + victim, set, 1, 0), 0, 0);
      drain();
      expect_true(u_l2.ar_total == 1, $sformatf("evicted line refetched with %0d ARs", u_l2.ar_total
                  ));
    end
  endtask

  // Entry p is younger than entry idx when (p - idx) mod 64 is 1 to 32
  function automatic bit younger(input logic [5:0] p, input logic [5:0] idx);
    logic [5:0] age;
    age = p - idx;
    return age != 0 && age <= 6'd32;
  endfunction

  function automatic longint line_of_pc(input logic [38:0] pc);
    longint ppn;
    void'(translate(longint'(pc[38:12]), ppn));
    return (ppn << 6) | longint'(pc[11:6]);
  endfunction

  function automatic int lookups_of(input int page);
    return lookups.exists(vpn_of(page)) ? lookups[vpn_of(page)] : 0;
  endfunction

  // Override while the prefetcher holds entries on both sides of the index.
  // All entries of the second page wait behind the stalled MSHRs, and a
  // younger one whose ITLB lookup has not gone out by the override must be
  // dropped. The lookups of that page are counted to tell which.
  task automatic override_prefetches();
    localparam int PAGE_LATE = PAGE_DIRECTED + 10;
    logic [5:0] ovr;
    int         ars     [$];
    int         held;
    int         looked_before;
    int         looked_after;
    int         rank;
    int         waiting;
    logic [5:0] first_pf;
    set_knobs(100, 100, 100, 4, 8, 100, 100, 0);

    // Warm four lines for a stream of demand hits
    for (int s = 0; s < 4; s++) push_demand(make_pc(PAGE_DIRECTED, s, 0, 0), 0, 0);
    drain();
    u_l2.clear_stats();

    // Fill the eight MSHRs with prefetches of entries ahead of fetch
    u_l2.freeze = 1;
    first_pf = next_idx + 6'd20;
    next_pf_idx = first_pf;
    for (int s = 0; s < 8; s++) push_prefetch(make_pc(PAGE_DIRECTED + 9, s * 3, 0, 0));
    wait_cycles(200);
    expect_true(u_l2.ar_total == 8, $sformatf(
                "%0d ARs for eight prefetch entries with the L2 stalled, expected 8",
                u_l2.ar_total));

    // Keep the ITLB busy with demand hits while four more entries arrive
    for (int s = 0; s < 20; s++) push_demand(make_pc(PAGE_DIRECTED, s % 4, 0, 0), 0, 0);
    wait_cycles(3);
    for (int s = 0; s < 4; s++) push_prefetch(make_pc(PAGE_LATE, s * 5 + 1, 1, 0));
    wait_cycles(5);

    // Override the eighth prefetch entry, so the last four are younger
    step();
    ovr = first_pf + 6'd7;
    bpu_ovr_valid = 1;
    bpu_ovr_idx = ovr;
    for (int k = pf_q.size() - 1; k >= 0; k--) if (younger(pf_q[k].idx, ovr)) pf_q.delete(k);
    if (ftq_pf_valid && younger(ftq_pf_idx, ovr)) ftq_pf_valid = 0;
    held = pf_log.size();
    foreach (pf_log[k]) ars.push_back(u_l2.ar_count_of(line_of_pc(pf_log[k].pc)));
    looked_before = lookups_of(PAGE_LATE);
    step();
    looked_after = lookups_of(PAGE_LATE);
    bpu_ovr_valid = 0;
    next_idx = ovr + 6'd1;
    next_pf_idx = next_idx;

    // Release the L2 and count the bursts of the waiting younger entries
    u_l2.freeze = 0;
    drain();
    rank = 0;
    waiting = 0;
    for (int k = 0; k < held; k++) begin
      if (pf_log[k].pc[38:12] != 27'(vpn_of(PAGE_LATE))) continue;
      if (younger(pf_log[k].idx, ovr) && rank >= looked_after && ars[k] == 0) begin
        waiting++;
        expect_true(u_l2.ar_count_of(line_of_pc(pf_log[k].pc)) == 0, $sformatf(
                    "prefetch of entry %0d waited for its ITLB lookup at the override of entry %0d and still sent an AR",
                    pf_log[k].idx, ovr));
      end
      rank++;
    end
    expect_true(waiting != 0, "no younger prefetch entry waited for its ITLB lookup at the override");
    $display(
        "  override of entry %0d: %0d prefetch entries taken, %0d lookups of the second page before it, %0d in its cycle, %0d younger entries waiting for a lookup",
        ovr, held, looked_before, looked_after - looked_before, waiting);
  endtask

  task automatic case_override();
    int lagging_tails;
    lagging_tails = 0;
    set_knobs(100, 70, 100, 4, 30, 90, 90, 3);
    do_reset(4, 0, 0);
    u_l2.clear_stats();
    override_prefetches();

    set_knobs(100, 70, 100, 4, 30, 90, 90, 3);
    for (int r = 0; r < 24 && !wd_fired; r++) begin
      // Leave a tail waiting on a slow refill after its entry's block has
      // gone, then skip entries served by the micro-op cache. The next
      // override then lies 33 to 43 entries past the tail's entry.
      if (r % 6 == 5) begin
        logic [38:0] pc;
        access_t     head;
        access_t     tail;
        wait_delivered();
        pc = make_pc(PAGE_DIRECTED + 11, urange(0, 62), 1, 14);
        src_q.push_back(new_access(pc, 15, 0));
        wait_delivered();
        u_l2.lat_min = 150;
        u_l2.lat_max = 200;
        head = new_access(pc, 15, 0);
        tail = head;
        tail.pc = {pc[38:5] + 34'd1, 5'd0};
        tail.start_off = 0;
        tail.end_off = 0;
        tail.tail = 1;
        src_q.push_back(head);
        src_q.push_back(tail);
        for (int i = 0; i < 1000 && !wd_fired; i++) begin
          if (src_q.size() == 0 && !fetch_ic_valid
              && (exp_q.size() == 0 || (exp_q.size() == 1 && exp_q[0].acc.tail)))
            break;
          step();
        end
        if (exp_q.size() != 0) lagging_tails++;
        u_l2.lat_min = 4;
        u_l2.lat_max = 30;
        next_idx += 6'(urange(33, 40));
      end

      for (int s = 0; s < 6; s++)
      push_demand(
          make_pc(
          urange(PAGE_DIRECTED, PAGE_DIRECTED + 3), urange(0, 15), urange(0, 1), urange(0, 15)), 0,
          1);
      wait_cycles(urange(1, 12));

      // Override the newest entry read by fetch or one not yet read
      step();
      pd_ic_ready = 0;
      bpu_ovr_valid = 1;
      bpu_ovr_idx = next_idx - 6'd1 + 6'(urange(0, 3));
      step();
      bpu_ovr_valid = 0;
      next_idx = bpu_ovr_idx + 1;

      // Keep every other access within 32 entries of the next override
      if (r % 3 == 2) wait_delivered();
    end
    drain();
    $display("  %0d overrides with a tail more than 32 entries behind", lagging_tails);
  endtask

  task automatic case_back_to_back_restarts();
    set_knobs(100, 80, 100, 4, 20, 90, 90, 3);
    do_reset(4, 0, 0);
    for (int r = 0; r < 16 && !wd_fired; r++) begin
      for (int s = 0; s < 4; s++)
      push_demand(
          make_pc(
          urange(PAGE_DIRECTED, PAGE_DIRECTED + 3), urange(0, 15), urange(0, 1), urange(0, 15)), 0,
          1);
      wait_cycles(urange(0, 8));
      // Second restart in cycle 1 of the first
      restart(urange(0, 1), 1, make_pc(PAGE_DIRECTED, urange(0, 15), 0, 0));
      rs_valid = 1;
      rs_flush = r % 3 == 0;
      rs_flush_kind = r % 6 == 0 ? 2'd1 : 2'd0;
      src_q.delete();
      step();
      rs_valid = 0;
      rs_flush = 0;
      fetch_ic_valid = 0;
      fetch_taken = 0;
      push_demand(make_pc(PAGE_DIRECTED + 1, urange(0, 15), urange(0, 1), urange(0, 15)), 1, 1);
      present(src_q.pop_front());
      if (src_q.size() != 0) src_q[0].first = 1;
      wait_delivered();
    end
    drain();
  endtask

  task automatic case_prefetch_disabled();
    set_knobs(100, 100, 100, 4, 10, 100, 100, 0);
    do_reset(4, 0, 0);
    ctrl_pf_dis = 1;
    u_l2.clear_stats();
    for (int s = 0; s < 8; s++) push_prefetch(make_pc(PAGE_DIRECTED + 16, s, 0, 0));
    wait_cycles(200);
    expect_true(u_l2.ar_total == 0, $sformatf("%0d ARs with prefetch disabled", u_l2.ar_total));
    pf_q.delete();
    ftq_pf_valid = 0;
    ctrl_pf_dis  = 0;
    for (int s = 0; s < 8; s++) push_demand(make_pc(PAGE_DIRECTED + 16, s, 1, 0), 0, 0);
    drain();
  endtask

  task automatic case_kill();
    logic [38:0] pc;
    logic [38:0] other_pc;
    longint line;
    int ars;
    set_knobs(100, 100, 100, 4, 12, 100, 100, 0);
    do_reset(4, 0, 0);

    // First entry alone, with its tail presented in cycle 2, resident or
    // missing, the kill in cycle 2 or 3, and the next access right after the
    // kill or 80 cycles later
    for (int variant = 0; variant < 16 && !wd_fired; variant++) begin
      bit with_tail;
      bit resident;
      bit late_next;
      bit late_kill;
      with_tail = variant[0];
      resident = variant[1];
      late_next = variant[2];
      late_kill = variant[3];
      pc = make_pc(PAGE_DIRECTED + 17, variant < 8 ? 2 * variant : 32 + variant, 1, 9);
      line = pa_line_of(PAGE_DIRECTED + 17, variant < 8 ? 2 * variant : 32 + variant);
      if (resident) begin
        push_demand(pc, 0, 0);
        wait_delivered();
      end
      wait_cycles(4);
      u_l2.clear_stats();

      // Restart, first access in cycle 1, kill in cycle 2 or 3
      restart(0, 0, 0);
      if (with_tail) push_straddle(pc, 1);
      else src_q.push_back(new_access(pc, 15, 1));
      present(src_q.pop_front());
      kill_after_restart(late_kill);
      expect_true(exp_q.size() == 0, "kill left an access of the first entry expected");

      // Nothing of the killed accesses may be delivered while nothing is expected
      if (late_next) wait_cycles(80);

      // The next access reads the same line and must not fetch it again
      push_demand(make_pc(PAGE_DIRECTED + 17, 2 * variant, 0, 3), 0, 0);
      wait_delivered();
      ars = u_l2.ar_count_of(line);
      expect_true(ars <= 1, $sformatf(
                  "kill variant %0d: %0d ARs for the killed line, expected at most one", variant,
                  ars));
      expect_true(resident ? ars == 0 : 1'b1, $sformatf(
                  "kill variant %0d: resident line fetched again", variant));
      wait_cycles(6);
    end

    // A later entry's access meets the kill: presented in the kill cycle, or
    // accepted in cycle 1 ahead of the first entry. It is delivered, and only
    // the first entry's access is dropped.
    for (int variant = 0; variant < 4 && !wd_fired; variant++) begin
      access_t first_acc;
      access_t other_acc;
      pc = make_pc(PAGE_DIRECTED + 17, 20 + variant, 0, 4);
      other_pc = make_pc(PAGE_DIRECTED + 17, 24 + variant, variant % 2, 0);
      if (variant >= 2) begin
        push_demand(other_pc, 0, 0);
        wait_delivered();
      end
      restart(0, 0, 0);
      first_acc = new_access(pc, 15, 1);
      other_acc = new_access(other_pc, 15, 0);
      if (variant % 2 == 0) begin
        present(first_acc);
        step();
        if (fetch_ic_valid) fail("first access not accepted in cycle 1");
        present(other_acc);
      end else begin
        present(other_acc);
        step();
        if (fetch_ic_valid) fail("later access not accepted in cycle 1");
        present(first_acc);
      end
      fetch_ic_kill = 1;
      step();
      fetch_ic_kill = 0;
      if (fetch_ic_valid) fail("access presented with the kill not accepted");
      expect_true(exp_q.size() == 1 && !exp_q[0].acc.first, $sformatf(
                  "kill with a later access (variant %0d): %0d accesses expected, expected the later one",
                  variant,
                  exp_q.size()
                  ));
      wait_delivered();
      wait_cycles(6);
    end
    expect_true(kills == 20, $sformatf("%0d kills presented, expected 20", kills));
    drain();
  endtask

  // Present an entry that ends at offset 15 and its tail access
  function automatic void push_straddle(input logic [38:0] pc, input bit first);
    access_t a;
    access_t t;
    a = new_access(pc, 15, first);
    t = a;
    t.pc = {pc[38:5] + 34'd1, 5'd0};
    t.start_off = 0;
    t.end_off = 0;
    t.tail = 1;
    src_q.push_back(a);
    src_q.push_back(t);
  endfunction

  task automatic case_tail_translation();
    logic [38:0] pc;
    longint cross_vpn;
    int lookups;
    int expected;
    set_knobs(100, 100, 100, 4, 8, 100, 100, 0);
    do_reset(4, 0, 0);

    // Map the page after the directed page, for a tail that crosses a page
    cross_vpn = vpn_of(PAGE_DIRECTED + 18) + 1;
    page_ppn[cross_vpn] = 64'h9000 + longint'(PAGE_DIRECTED);

    // Variants: tail in the same line, in the next line of the page, in the next page
    for (int variant = 0; variant < 3 && !wd_fired; variant++) begin
      for (int restarted = 0; restarted < 2; restarted++) begin
        for (int itlb_miss = 0; itlb_miss < 2; itlb_miss++) begin
          case (variant)
            0: pc = make_pc(PAGE_DIRECTED + 18, 10, 0, 15);
            1: pc = make_pc(PAGE_DIRECTED + 18, 11, 1, 15);
            default: pc = make_pc(PAGE_DIRECTED + 18, 63, 1, 15);
          endcase
          expected = variant == 2 ? 2 : 1;

          // Warm both blocks, then fetch the entry and its tail
          push_straddle(pc, 0);
          wait_delivered();
          wait_cycles(6);
          if (restarted != 0) begin
            restart(0, 0, 0);
            push_straddle(pc, 1);
            present(src_q.pop_front());
          end else begin
            push_straddle(pc, 0);
          end
          if (itlb_miss != 0) u_itlb.miss_until[longint'(pc[38:12])] = u_itlb.cycle + 3;
          lookups = u_itlb.requests;
          wait_delivered();
          lookups = u_itlb.requests - lookups;
          if (itlb_miss == 0)
            expect_true(lookups == expected, $sformatf(
                        "tail variant %0d (restart %0d): %0d ITLB lookups for an entry and its tail, expected %0d",
                        variant,
                        restarted,
                        lookups,
                        expected
                        ));
          if (restarted != 0 && itlb_miss == 0)
            $display("  tail variant %0d after a restart: tail delivered %0d cycles after the first access was accepted",
                     variant, first_latency + 1 + last_latency - first_latency);
          wait_cycles(4);
        end
      end
    end
    page_ppn.delete(cross_vpn);
    drain();
  endtask

  // The refill-priority window outlasts an ITLB miss on the first access. It
  // may close only once the first entry, tail included, has been read, two
  // cycles before its last block reaches predecode. With refills waiting, the
  // first entry is also delivered as early as without.
  task automatic case_first_window();
    logic [38:0] pc;
    int latency[2];
    set_knobs(100, 100, 100, 3, 3, 100, 100, 0);
    do_reset(4, 0, 0);
    for (int variant = 0; variant < 12 && !wd_fired; variant++) begin
      int delay;
      bit with_tail;
      delay = variant / 2;
      with_tail = variant[0];
      pc = make_pc(PAGE_DIRECTED + 21, 3 + delay, delay % 2, with_tail ? 15 : 2);
      if (with_tail) push_straddle(pc, 0);
      else push_demand(pc, 0, 0);
      push_demand(make_pc(PAGE_DIRECTED + 22, 3 + delay, 0, 0), 0, 0);
      push_demand(make_pc(PAGE_DIRECTED + 22, 3 + delay, 1, 0), 0, 0);
      wait_delivered();
      for (int pending = 0; pending < 2; pending++) begin
        if (pending != 0) begin
          // Four lines whose halves wait to be written across the restart
          u_l2.freeze = 1;
          for (int s = 0; s < 4; s++)
            push_prefetch(make_pc(PAGE_DIRECTED + 23, 8 * delay + s, 0, 0));
          for (int s = 0; s < 4; s++) wait_ar(pa_line_of(PAGE_DIRECTED + 23, 8 * delay + s), 1);
          u_l2.freeze = 0;
          for (int s = 0; s < 4; s++)
            wait_burst_done(pa_line_of(PAGE_DIRECTED + 23, 8 * delay + s), 1);
          wait_cycles(delay);
        end

        // First access misses in the ITLB, later entries of another page follow
        restart(0, 0, 0);
        if (with_tail) push_straddle(pc, 1);
        else src_q.push_back(new_access(pc, int'(pc[4:1]) + 2, 1));
        src_q.push_back(new_access(make_pc(PAGE_DIRECTED + 22, 3 + delay, 0, 0), 15, 0));
        src_q.push_back(new_access(make_pc(PAGE_DIRECTED + 22, 3 + delay, 1, 0), 7, 0));
        present(src_q.pop_front());
        u_itlb.miss_until[longint'(pc[38:12])] = u_itlb.cycle + 2;
        window_watch = 1;
        window_closed_at = -1;
        first_done_at = -1;
        wait_delivered();
        window_watch = 0;
        latency[pending] = first_latency;
        expect_true(first_done_at >= 0 && window_closed_at >= first_done_at - 2, $sformatf(
                    "variant %0d: refill priority window closed in cycle %0d, first entry delivered in cycle %0d",
                    variant,
                    window_closed_at,
                    first_done_at
                    ));
        wait_cycles(30);
      end
      $display("  first entry after an ITLB miss (tail %0d): %0d cycles, %0d with refills waiting",
               with_tail, latency[0], latency[1]);
      expect_true(latency[1] == latency[0], $sformatf(
                  "first entry after an ITLB miss took %0d cycles with refills waiting, %0d without",
                  latency[1],
                  latency[0]
                  ));
    end
    drain();
  endtask

  // A lookup or probe that races a finishing refill of its line joins it or
  // reads again, so no line takes a second way and no second burst goes out.
  // Half 1 of a line is written last, so the first lookup reads half 0.
  task automatic case_refill_race();
    logic [38:0] pc;
    longint line;
    int set;
    set_knobs(100, 100, 100, 10, 10, 100, 100, 0);
    for (int part = 0; part < 3 && !wd_fired; part++) begin
      do_reset(4, 0, 0);
      for (int delay = 0; delay < 28 && !wd_fired; delay++) begin
        set = (delay * 9 + part * 21) % 64;
        pc = make_pc(PAGE_DIRECTED + 24 + part, set, 0, 0);
        line = pa_line_of(PAGE_DIRECTED + 24 + part, set);
        u_l2.clear_stats();
        if (part == 0) begin
          // Demand lookups against a prefetch refill
          push_prefetch(pc);
          wait_ar(line, 1);
          wait_cycles(delay);
          push_demand(pc, 0, 0);
          push_demand(make_pc(PAGE_DIRECTED + 24 + part, set, 1, 3), 0, 0);
        end else begin
          // A demand refill whose access a restart dropped
          push_demand(pc, 0, 0);
          wait_ar(line, 1);
          restart(0, 0, 0);
          wait_cycles(delay);
          if (part == 1) begin
            // Prefetch probes against it
            push_prefetch(pc);
            push_prefetch(make_pc(PAGE_DIRECTED + 24 + part, set, 1, 0));
          end else begin
            // Demand lookups against it
            push_demand(pc, 0, 0);
            push_demand(make_pc(PAGE_DIRECTED + 24 + part, set, 1, 3), 0, 0);
          end
        end
        drain();
        expect_true(u_l2.ar_count_of(line) == 1, $sformatf(
                    "race part %0d delay %0d: %0d ARs for line %h, expected one",
                    part,
                    delay,
                    u_l2.ar_count_of(
                        line
                    ),
                    line
                    ));
      end
    end

    // A demand request that waits for a free MSHR while another line of its
    // set finishes its refill keeps asking until it is accepted, which the
    // cache checker asserts. The other line's burst is the first to end, so
    // every MSHR stays busy until then.
    set_knobs(100, 100, 100, 80, 80, 100, 100, 0);
    do_reset(4, 0, 0);
    for (int round = 0; round < 4 && !wd_fired; round++) begin
      longint other_line;
      set = 5 + 11 * round;
      line = pa_line_of(PAGE_DIRECTED + 24, set);
      other_line = pa_line_of(PAGE_DIRECTED + 25, set);
      u_l2.clear_stats();
      u_l2.lat_min = 80;
      u_l2.lat_max = 80;
      push_prefetch(make_pc(PAGE_DIRECTED + 25, set, 0, 0));
      wait_ar(other_line, 1);
      u_l2.lat_min = 600;
      u_l2.lat_max = 600;
      for (int k = 1; k < 8; k++) push_prefetch(make_pc(PAGE_DIRECTED + 26, set + k, 0, 0));
      for (int i = 0; i < 300 && u_l2.ar_total < 8 && !wd_fired; i++) step();
      expect_true(u_l2.ar_total == 8, $sformatf(
                  "waiting request round %0d: %0d ARs, expected eight", round, u_l2.ar_total));
      push_demand(make_pc(PAGE_DIRECTED + 24, set, round % 2, 0), 0, 0);
      wait_delivered(2000);
      drain();
      expect_true(u_l2.ar_count_of(line) == 1 && u_l2.ar_count_of(other_line) == 1, $sformatf(
                  "waiting request round %0d: %0d and %0d ARs for the two lines of set %0d",
                  round,
                  u_l2.ar_count_of(
                      line
                  ),
                  u_l2.ar_count_of(
                      other_line
                  ),
                  set
                  ));
    end
  endtask

  // Random traffic on the seed
  task automatic case_random(input int count, input logic [1:0] priv);
    int sets[16];
    int set_count;
    int next_report;
    set_knobs(urange(50, 100), urange(40, 100), urange(40, 100), 1, urange(8, 40), urange(40, 100),
              urange(60, 100), urange(0, 10));
    cur_priv = priv;
    u_itlb.exp_priv = priv;
    u_l2.check_prot = 1;
    u_l2.exp_prot0 = priv != 0;
    do_reset(4, 0, 0);
    u_l2.clear_stats();
    u_itlb.misses = 0;
    set_count = urange(4, 16);
    for (int k = 0; k < 16; k++) sets[k] = urange(0, 63);
    next_report = 500;
    while (accepted < count && !wd_fired) begin
      int n;
      n = urange(1, 8);
      for (int k = 0; k < n; k++) begin
        int page;
        int r;
        logic [38:0] pc;
        r = urange(0, 99);
        page = r < 84 ? urange(0, POOL_PAGES - 1) :
            (r < 88 ? urange(PAGE_PF, PAGE_AF) :
             (r < 98 ? urange(PAGE_SLVERR, PAGE_DECERR) : PAGE_UNMAPPED));
        pc = make_pc(page, sets[urange(0, set_count-1)], urange(0, 1), urange(0, 15));
        if (chance(50)) push_prefetch(pc);
        push_demand(pc, 0, 1);
      end
      if (chance(10)) push_prefetch(make_pc(urange(0, POOL_PAGES - 1), urange(0, 63), 0, 0));
      for (int i = 0; i < 400 && src_q.size() > 4 && !wd_fired; i++) step();
      if (chance(4)) begin
        int kind;
        kind = urange(0, 99) < 55 ? 0 : (urange(0, 99) < 60 ? 1 : (urange(0, 1) != 0 ? 2 : 3));
        if (kind == 2) begin
          for (int k = 0; k < 12; k++)
          bump_version(pa_line_of(urange(0, POOL_PAGES - 1), sets[urange(0, set_count-1)]));
        end
        restart(kind, 1, make_pc(
                urange(0, POOL_PAGES - 1), sets[urange(0, set_count-1)], urange(0, 1), urange(0, 15)
                ));
        if (chance(25)) kill_after_restart(chance(50));
      end
      if (chance(2)) begin
        int stall;
        stall = urange(10, 60);
        for (int i = 0; i < stall; i++) begin
          step();
          pd_ic_ready = 0;
        end
      end
      if (accepted >= next_report) begin
        $display("  %0d accesses accepted, %0d delivered, %0d restarts, %0d ARs", accepted,
                 delivered, restarts, u_l2.ar_total);
        next_report += 500;
      end
    end
    drain();
    $display(
        "  %0d ARs, at most %0d outstanding, %0d faulting blocks, %0d eviction notices, %0d ITLB misses",
        u_l2.ar_total, u_l2.max_out, faults_seen, notice_total, u_itlb.misses);
    u_l2.check_prot = 0;
    cur_priv = 2'd3;
    u_itlb.exp_priv = 2'd3;
  endtask

  // Run one case and count it
  // Hold a demand access in stage R under predecode backpressure while a
  // refill half of its parity waits. Every half must be written by the fifth
  // cycle of its offer, the held block must match memory, and the refilled
  // line must hit. In the evicting variants the set is full and the lines
  // are touched so that the refill evicts the held access's own line, which
  // must then be fetched again.
  task automatic case_held_refill();
    localparam int SET = 29;
    localparam int PAGE_NEW = PAGE_DIRECTED + 8;
    localparam int PAGE_FILLER = PAGE_DIRECTED + 9;
    int lines_way[8];
    for (int variant = 0; variant < 4 && !wd_fired; variant++) begin
      bit evict;
      int par;
      int resident;
      longint new_line;
      longint held_line;
      logic [38:0] held_pc;
      int notices_before;
      int held_cycles;
      evict = variant >= 2;
      par = variant % 2;
      resident = evict ? 8 : 4;
      new_line = pa_line_of(PAGE_NEW, SET);
      held_line = pa_line_of(PAGE_DIRECTED, SET);
      held_pc = make_pc(PAGE_DIRECTED, SET, par, 0);
      set_knobs(100, 100, 100, 3, 6, 100, 100, 0);
      do_reset(4, 0, 0);

      // Warm three lines of other sets, then the set one line at a time, and
      // touch its lines in order
      for (int t = 0; t < 3; t++) push_demand(make_pc(PAGE_FILLER, SET + 1 + t, par, 0), 0, 0);
      wait_delivered();
      for (int t = 0; t < resident; t++) begin
        push_demand(make_pc(PAGE_DIRECTED + t, SET, par, 0), 0, 0);
        wait_delivered();
        lines_way[t] = int'(last_way);
      end
      for (int t = 0; t < resident; t++)
      push_demand(make_pc(PAGE_DIRECTED + t, SET, 1 - par, 0), 0, 0);
      wait_delivered();
      wait_cycles(10);

      // Start the new line's burst with the L2 stalled
      u_l2.clear_stats();
      u_l2.freeze = 1;
      push_prefetch(make_pc(PAGE_NEW, SET, 0, 0));
      wait_ar(new_line, 1);

      // Fill the output, skid and stage 3 with hits of other sets, hold line 0
      // in stage R and a miss behind it
      pd_ready_pct = 0;
      for (int t = 0; t < 3; t++) push_demand(make_pc(PAGE_FILLER, SET + 1 + t, par, 0), 0, 0);
      push_demand(held_pc, 0, 0);
      push_demand(make_pc(PAGE_DIRECTED, SET + 4, par, 0), 0, 0);
      held_cycles = 0;
      for (int i = 0; i < 200 && held_cycles < 8; i++) begin
        step();
        if (u_dut.r_hold && u_dut.r_par_reg == 1'(par)) held_cycles++;
      end
      expect_true(held_cycles == 8, $sformatf(
                  "variant %0d: no access held in stage R under backpressure", variant));

      // Release the burst and keep the backpressure on
      notices_before = notice_total;
      held_writes = 0;
      offer_new = 1;
      fill_watch = 1;
      u_l2.freeze = 0;
      wait_burst_done(new_line, 1);
      wait_cycles(150);
      fill_watch = 0;
      expect_true(held_writes != 0, $sformatf(
                  "variant %0d: no half was written while an access held its parity", variant));
      if (evict) begin
        expect_true(
            notice_total == notices_before + 1 && last_notice_set == 6'(SET)
                    && int'(last_notice_way) == lines_way[0],
            $sformatf(
            "variant %0d: the refill did not evict the held line's way %0d (notice set %0d way %0d)",
            variant,
            lines_way[0],
            last_notice_set,
            last_notice_way
            ));
      end

      // Deliver the held block, then read the new line
      pd_ready_pct = 100;
      wait_delivered();
      expect_true(u_l2.ar_count_of(held_line) == int'(evict), $sformatf(
                  "variant %0d: held line fetched %0d times after the hold, expected %0d",
                  variant,
                  u_l2.ar_count_of(
                      held_line
                  ),
                  int'(evict)
                  ));
      u_l2.clear_stats();
      push_demand(make_pc(PAGE_NEW, SET, 0, 0), 0, 0);
      push_demand(make_pc(PAGE_NEW, SET, 1, 0), 0, 0);
      wait_delivered();
      expect_true(
          u_l2.ar_total == 0, $sformatf(
          "variant %0d: %0d ARs for the refilled line, expected a hit", variant, u_l2.ar_total));
      $display("  held access, parity %0d, %s: %0d halves written under the hold", par,
               evict ? "held line evicted" : "no eviction", held_writes);
      drain();
    end
  endtask

  task automatic run_case(input string name, input int id, input int count);
    int err_start;
    err_start = total_errors();
    accepted = 0;
    delivered = 0;
    restarts = 0;
    kills = 0;
    faults_seen = 0;
    notice_total = 0;
    wd_fired = 0;
    $display("case %s", name);
    case (id)
      0: case_hit_latency();
      1: case_eight_mshrs();
      2: case_merge_prefetch();
      3: case_demand_errors();
      4: case_prefetch_errors();
      5: case_fencei_inflight();
      6: case_fencei_full_buffer();
      7: case_fencei_clear();
      8: case_redirect_refill();
      9: case_reset_mid_burst();
      10: case_eviction_notice();
      11: case_random(count, 2'd3);
      12: case_random(count / 2, 2'd0);
      13: case_random(count / 2, 2'd1);
      14: case_override();
      15: case_back_to_back_restarts();
      16: case_prefetch_disabled();
      17: case_kill();
      18: case_tail_translation();
      19: case_first_window();
      20: case_refill_race();
      21: case_held_refill();
      default: fail("unknown case");
    endcase
    if (total_errors() == err_start && !wd_fired) begin
      passed++;
      $display("case %s passed: %0d accesses, %0d blocks, %0d restarts", name, accepted, delivered,
               restarts);
    end else begin
      failed++;
      failed_names = {failed_names, " ", name};
      $display("case %s FAILED with %0d errors", name, total_errors() - err_start);
    end
  endtask

  initial begin
    int unsigned seed;
    int count;
    string only;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("count=%d", count)) count = 3000;
    if (!$value$plusargs("case=%s", only)) only = "";
    rng_seed(seed);
    build_tables();
    $display("tb_af_icache: seed %0d, ITLB latency %0d, %0d random accesses", seed, ITLB_LATENCY,
             count);
    begin
      string names[22];
      names = '{
          "hit_latency",
          "eight_mshrs",
          "merge_prefetch",
          "demand_errors",
          "prefetch_errors",
          "fencei_inflight",
          "fencei_full_buffer",
          "fencei_clear",
          "redirect_refill",
          "reset_mid_burst",
          "eviction_notice",
          "random_m",
          "random_u",
          "random_s",
          "override",
          "back_to_back_restarts",
          "prefetch_disabled",
          "kill",
          "tail_translation",
          "first_window",
          "refill_race",
          "held_refill"
      };
      for (int id = 0; id < 22; id++) begin
        if (only == "" || only == names[id]) run_case(names[id], id, count);
      end
    end
    $display("%0d ARs matched to the accesses and prefetch entries of their lines",
             bursts_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $display("failed cases:%s", failed_names);
      $fatal(1, "tb_af_icache failed");
    end
    $finish;
  end

  // Bound a run that stops making progress altogether
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3_000_000;
    wait (cycle > limit);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "cycle limit reached");
  end

endmodule
