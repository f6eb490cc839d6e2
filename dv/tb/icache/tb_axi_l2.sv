// AXI4 L2 read slave model

module tb_axi_l2 (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  2:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arlock,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    output logic         rvalid,
    input  logic         rready,
    output logic [  2:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);
  import tb_icache_pkg::*;

  // Knobs set by the test
  int             lat_min = 2;
  int             lat_max = 20;
  int             ar_ready_pct = 80;
  int             r_valid_pct = 90;
  bit             freeze = 0;
  bit             check_prot = 0;
  bit             exp_prot0 = 0;

  // Statistics and events seen by the test
  int             errors = 0;
  int             ar_total = 0;
  int             out_count = 0;
  int             max_out = 0;
  int             ar_count          [longint];
  int             done_count        [longint];
  int             fills_ub          [64];
  longint         cycle = 0;

  // Outstanding bursts, one per ID
  bit             b_valid           [ 8];
  longint         b_line            [ 8];
  logic   [511:0] b_data            [ 8];
  logic   [  7:0] b_resp            [ 8];
  int             b_beat            [ 8];
  longint         b_ready           [ 8];

  logic           ar_wait_reg;
  logic   [  2:0] ar_id_reg;
  logic   [ 39:0] ar_addr_reg;
  logic   [  2:0] ar_prot_reg;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR %0t l2: %s", $time, msg);
  endfunction

  function automatic int ar_count_of(input longint line);
    return ar_count.exists(line) ? ar_count[line] : 0;
  endfunction

  function automatic int done_count_of(input longint line);
    return done_count.exists(line) ? done_count[line] : 0;
  endfunction

  function automatic void clear_stats();
    ar_count.delete();
    done_count.delete();
    ar_total = 0;
    max_out  = out_count;
  endfunction

  function automatic void clear_fills();
    for (int s = 0; s < 64; s++) fills_ub[s] = 0;
  endfunction

  // Accept an address
  function automatic void take_ar();
    longint line;
    line = longint'(araddr[39:6]);
    if (araddr[5:0] != 0) fail($sformatf("unaligned araddr %h", araddr));
    if (arlen != 3 || arsize != 4 || arburst != 1 || arlock != 0 || arcache != 2)
      fail($sformatf(
           "AR fields len %0d size %0d burst %0d lock %0d cache %0d",
           arlen,
           arsize,
           arburst,
           arlock,
           arcache
           ));
    if (arprot[2] != 1 || arprot[1] != 0) fail($sformatf("arprot %b", arprot));
    if (check_prot && arprot[0] != exp_prot0)
      fail($sformatf("arprot %b for the privilege", arprot));
    if (b_valid[arid]) fail($sformatf("AR id %0d already outstanding", arid));
    b_valid[arid] = 1;
    b_line[arid]  = line;
    b_beat[arid]  = 0;
    b_ready[arid] = cycle + longint'(urange(lat_min, lat_max));
    b_resp[arid]  = 8'h00;
    for (int k = 0; k < 4; k++) begin
      b_data[arid][128*k+:128] = beat_data(line, k, version_of(line));
      if (err_resp.exists(line) && err_beats[line][k]) b_resp[arid][2*k+:2] = err_resp[line];
    end
    if (err_resp.exists(line) && err_once[line]) err_resp.delete(line);
    ar_count[line] = ar_count_of(line) + 1;
    ar_total++;
    out_count++;
    if (out_count > max_out) max_out = out_count;
    if (out_count > 8) fail("more than eight bursts outstanding");
  endfunction

  // Retire a beat
  function automatic void take_r();
    int id;
    id = int'(rid);
    b_beat[id]++;
    if (b_beat[id] == 4) begin
      b_valid[id] = 0;
      out_count--;
      done_count[b_line[id]] = done_count_of(b_line[id]) + 1;
      if (b_resp[id] == 8'h00) fills_ub[b_line[id][5:0]]++;
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int i = 0; i < 8; i++) b_valid[i] = 0;
      out_count = 0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      ar_wait_reg <= 1'b0;
    end else begin
      // Address channel stability
      if (ar_wait_reg && (!arvalid || arid != ar_id_reg || araddr != ar_addr_reg
                          || arprot != ar_prot_reg))
        fail("AR request changed or dropped before ARREADY");
      ar_wait_reg <= arvalid && !arready;
      ar_id_reg   <= arid;
      ar_addr_reg <= araddr;
      ar_prot_reg <= arprot;

      if (arvalid && arready) take_ar();
      if (rvalid && !rready) fail("RREADY low outside reset");
      if (rvalid && rready) take_r();

      // Drive the next beat from any ready burst
      if (!rvalid || rready) begin
        int pick;
        int n;
        pick = -1;
        n = 0;
        if (!freeze && chance(r_valid_pct)) begin
          for (int i = 0; i < 8; i++) begin
            if (b_valid[i] && b_ready[i] <= cycle) begin
              n++;
              if (urange(1, n) == 1) pick = i;
            end
          end
        end
        if (pick >= 0) begin
          rvalid <= 1'b1;
          rid <= 3'(pick);
          rdata <= b_data[pick][128*b_beat[pick]+:128];
          rresp <= b_resp[pick][2*b_beat[pick]+:2];
          rlast <= b_beat[pick] == 3;
        end else begin
          rvalid <= 1'b0;
        end
      end
      arready <= chance(ar_ready_pct);
    end
  end

endmodule
