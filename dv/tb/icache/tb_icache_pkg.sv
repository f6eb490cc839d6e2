// Instruction cache testbench models

package tb_icache_pkg;

  localparam int LINE_W = 34;
  localparam int PAGE_LINES = 64;

  // Random numbers from the run seed
  int unsigned rng_state = 32'h1234_5678;

  function automatic void rng_seed(input int unsigned seed);
    rng_state = seed ^ 32'h9e37_79b9;
    if (rng_state == 0) rng_state = 32'h1;
  endfunction

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int urange(input int lo, input int hi);
    if (hi <= lo) return lo;
    return lo + int'(rand32() % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(input int pct);
    return int'(rand32() % 100) < pct;
  endfunction

  // Memory contents, changed only together with a FENCE.I
  int unsigned line_version[longint];

  function automatic int unsigned version_of(input longint line);
    if (line_version.exists(line)) return line_version[line];
    return 0;
  endfunction

  function automatic void bump_version(input longint line);
    line_version[line] = version_of(line) + 1;
  endfunction

  function automatic logic [31:0] mix32(input logic [31:0] x);
    x ^= x >> 16;
    x *= 32'h7feb_352d;
    x ^= x >> 15;
    x *= 32'h846c_a68b;
    x ^= x >> 16;
    return x;
  endfunction

  function automatic logic [127:0] beat_data(input longint line, input int beat,
                                             input int unsigned version);
    logic [127:0] data;
    for (int k = 0; k < 4; k++) begin
      data[32*k+:32] = mix32(
          32'(line) * 32'd16 + 32'(beat * 4 + k) ^ (version * 32'h5bd1_e995) ^ 32'(line >> 28));
    end
    return data;
  endfunction

  function automatic logic [255:0] block_data(input longint line, input int half,
                                              input int unsigned version);
    return {beat_data(line, 2 * half + 1, version), beat_data(line, 2 * half, version)};
  endfunction

  // Error lines: response code, beats that carry it, and whether only the next burst fails
  logic [1:0] err_resp[longint];
  logic [3:0] err_beats[longint];
  bit err_once[longint];

  function automatic void set_error(input longint line, input logic [1:0] resp,
                                    input logic [3:0] beats, input bit once);
    err_resp[line]  = resp;
    err_beats[line] = beats;
    err_once[line]  = once;
  endfunction

  function automatic bit line_fails(input longint line);
    return err_resp.exists(line) && !err_once[line];
  endfunction

  // Translation table
  longint page_ppn[longint];
  bit page_fault[longint];
  bit access_fault[longint];

  function automatic int translate(input longint vpn, output longint ppn);
    ppn = 0;
    if (page_fault.exists(vpn)) return 2;
    if (access_fault.exists(vpn)) return 3;
    if (!page_ppn.exists(vpn)) return 2;
    ppn = page_ppn[vpn];
    return 0;
  endfunction

endpackage
