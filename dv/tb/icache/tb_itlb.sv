// ITLB model with a fixed latency

module tb_itlb #(
    parameter int LATENCY = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        req_valid,
    input  logic [26:0] req_vpn,
    input  logic [ 1:0] req_priv,
    output logic        resp_valid,
    output logic [ 1:0] resp_status,
    output logic [27:0] resp_ppn
);
  import tb_icache_pkg::*;

  // Knobs set by the test
  int            miss_pct = 5;
  bit            check_priv = 1;
  logic   [ 1:0] exp_priv = 2'd3;

  int            errors = 0;
  int            requests = 0;
  int            misses = 0;
  longint        cycle = 0;
  longint        miss_until      [longint];
  longint        calm_until      [longint];

  logic          pipe_valid      [LATENCY];
  logic   [ 1:0] pipe_status     [LATENCY];
  logic   [27:0] pipe_ppn        [LATENCY];

  assign resp_valid  = pipe_valid[LATENCY-1];
  assign resp_status = pipe_status[LATENCY-1];
  assign resp_ppn    = pipe_ppn[LATENCY-1];

  // Answer a lookup, with short miss windows that always end in a hit
  function automatic void lookup(input longint vpn, output logic [1:0] status,
                                 output logic [27:0] ppn);
    longint found;
    int     kind;
    ppn = '0;
    if (miss_until.exists(vpn) && cycle < miss_until[vpn]) begin
      status = 2'd1;
      misses++;
      return;
    end
    if ((!calm_until.exists(vpn) || cycle >= calm_until[vpn]) && chance(miss_pct)) begin
      miss_until[vpn] = cycle + longint'(urange(1, 6));
      calm_until[vpn] = miss_until[vpn] + 64;
      status = 2'd1;
      misses++;
      return;
    end
    kind = translate(vpn, found);
    status = 2'(kind);
    ppn = 28'(found);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int i = 0; i < LATENCY; i++) begin
        pipe_valid[i]  <= 1'b0;
        pipe_status[i] <= '0;
        pipe_ppn[i]    <= '0;
      end
    end else begin
      logic [ 1:0] status;
      logic [27:0] ppn;
      status = '0;
      ppn = '0;
      if (req_valid) begin
        requests++;
        if (check_priv && req_priv != exp_priv) begin
          errors++;
          $display("ERROR %0t itlb: request privilege %0d, expected %0d", $time, req_priv,
                   exp_priv);
        end
        lookup(longint'(req_vpn), status, ppn);
      end
      pipe_valid[0]  <= req_valid;
      pipe_status[0] <= status;
      pipe_ppn[0]    <= ppn;
      for (int i = 1; i < LATENCY; i++) begin
        pipe_valid[i]  <= pipe_valid[i-1];
        pipe_status[i] <= pipe_status[i-1];
        pipe_ppn[i]    <= pipe_ppn[i-1];
      end
    end
  end

endmodule
