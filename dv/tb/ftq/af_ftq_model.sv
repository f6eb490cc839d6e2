// FTQ reference model

`include "af_defines.vh"

// Model positions and random payloads are sized by assignment
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package af_ftq_model_pkg;

  localparam int PC_W = `AF_PC_W;
  localparam int DEPTH = `AF_FTQ_DEPTH;
  localparam int UPDQ_DEPTH = `AF_UPDQ_DEPTH;
  localparam int UPD_W = `AF_UPD_W;

  typedef bit [UPD_W-1:0] upd_rec_t;

  typedef struct {
    bit [PC_W-1:0]           start_pc;
    bit [3:0]                end_off;
    bit                      taken;
    bit [2:0]                kind;
    bit [PC_W-1:0]           target;
    bit [`AF_META_W-1:0]     meta;
    bit [`AF_HIST_W-1:0]     hist;
    bit [`AF_RAS_CKPT_W-1:0] ras;
  } entry_t;

  typedef struct {
    bit [3:0]      pc_off;
    bit [2:0]      hw_len;
    bit [2:0]      kind;
    bit            taken;
    bit [PC_W-1:0] target;
  } exit_t;

  // One cycle of inputs
  typedef struct {
    bit       rst_n;
    bit       rs_valid;
    bit       rs_flush;
    bit [4:0] rs_idx;
    exit_t    rs_exit;
    bit [1:0] cmt_valid;
    bit [4:0] cmt_idx[2];
    exit_t    cmt_exit[2];
    bit [1:0] wr_valid;
    entry_t   wr[2];
    bit [1:0] verify;
    bit [1:0] verify_quiet;
    bit       ovr_valid;
    bit [5:0] ovr_idx;
    entry_t   ovr;
    bit [1:0] upd_take;
    bit [1:0] fetch_take;
    bit       pf_take;
    bit [5:0] align_idx;
    bit [5:0] grp_idx[4];
  } stim_t;

  class af_ftq_model;

    // Positions count entries since reset and never wrap
    longint   head;
    longint   verified;
    longint   fetch;
    longint   prefetch;
    longint   tail;
    entry_t   slot            [DEPTH];
    bit       known           [DEPTH];
    upd_rec_t updq            [    $];
    bit       restart_pending;
    bit       written;
    int       violations;
    int       max_updq;
    int       max_live;

    function new();
      reset();
      max_updq = 0;
      max_live = 0;
    endfunction

    function void reset();
      head            = 0;
      verified        = 0;
      fetch           = 0;
      prefetch        = 0;
      tail            = 0;
      restart_pending = 0;
      written         = 0;
      updq.delete();
      foreach (known[i]) known[i] = 0;
    endfunction

    function void violation(string text);
      violations++;
      $display("MODEL: interface rule broken at position head %0d tail %0d: %s", head, tail, text);
    endfunction

    // Allocation state seen at the ports
    function int live();
      return int'(tail - head);
    endfunction

    // Only slots from the head up to the tail hold defined entries
    function bit live_slot(int s);
      int rel;
      rel = (s - int'(head % DEPTH) + DEPTH) % DEPTH;
      return known[s] && rel < live();
    endfunction

    function bit alloc_ok();
      return (DEPTH - live() >= 4) && (updq.size() + live() + 4 <= UPDQ_DEPTH);
    endfunction

    function bit restart_ok();
      return (DEPTH - live() >= 2) && (updq.size() + live() + 2 <= UPDQ_DEPTH);
    endfunction

    function bit fetch_valid(int i);
      return (fetch + i < verified) && (fetch + i < tail);
    endfunction

    function bit pf_valid();
      return (prefetch < tail) && (prefetch >= fetch);
    endfunction

    function bit [5:0] ptr(longint pos);
      return pos[5:0];
    endfunction

    // A five-bit index names the live entry with those low bits
    function longint pos_of_idx(bit [4:0] idx);
      bit [4:0] rel;
      rel = idx - head[4:0];
      return head + rel;
    endfunction

    function longint pos_of_ptr(bit [5:0] idx);
      bit [5:0] rel;
      rel = idx - head[5:0];
      return head + rel;
    endfunction

    function upd_rec_t make_rec(entry_t e, exit_t x);
      upd_rec_t r;
      r[`AF_UPD_START_PC]    = e.start_pc;
      r[`AF_UPD_END_OFF]     = e.end_off;
      r[`AF_UPD_PRED_TAKEN]  = e.taken;
      r[`AF_UPD_PRED_KIND]   = e.kind;
      r[`AF_UPD_PRED_TARGET] = e.target;
      r[`AF_UPD_META]        = e.meta;
      r[`AF_UPD_HIST]        = e.hist;
      r[`AF_UPD_RAS]         = e.ras;
      r[`AF_UPD_TAKEN]       = x.taken;
      r[`AF_UPD_OFF]         = x.pc_off;
      r[`AF_UPD_HWLEN]       = x.hw_len;
      r[`AF_UPD_KIND]        = x.kind;
      r[`AF_UPD_TARGET]      = x.target;
      return r;
    endfunction

    // Main-table skip rule of a record: quiet, and resolved as predicted
    function bit skipped(upd_rec_t r);
      bit [4:0] reach;
      bit [3:0] end_off;
      reach = 5'(r[`AF_UPD_OFF]) + 5'(r[`AF_UPD_HWLEN]);
      end_off = reach >= 5'd16 ? 4'd15 : 4'(reach - 5'd1);
      return r[`AF_UPD_META] >> `AF_META_QUIET & 1 && r[`AF_UPD_TAKEN] == r[`AF_UPD_PRED_TAKEN] &&
          (!r[`AF_UPD_TAKEN] || (r[`AF_UPD_KIND] == r[`AF_UPD_PRED_KIND] &&
           r[`AF_UPD_TARGET] == r[`AF_UPD_PRED_TARGET] && end_off == r[`AF_UPD_END_OFF]));
    endfunction

    // Advance one clock edge, the restart index names a slot before the commits
    function void step(stim_t s);
      longint k;
      longint j;
      int     s5;

      if (!s.rst_n) begin
        reset();
        return;
      end

      if (s.rs_valid) k = pos_of_idx(s.rs_idx);

      // Update records leave first, they were offered this cycle
      for (int i = 0; i < int'(s.upd_take); i++) begin
        if (updq.size() == 0) violation("update take from an empty queue");
        else void'(updq.pop_front());
      end

      // Commit records free the head entries
      for (int i = 0; i < 2; i++) begin
        if (s.cmt_valid[i]) begin
          if (head >= tail) violation("commit record with no live entry");
          s5 = int'(head % DEPTH);
          updq.push_back(make_rec(slot[s5], s.cmt_exit[i]));
          if (updq.size() > UPDQ_DEPTH) violation("update queue above its 40 records");
          head++;
        end
      end

      if (s.rs_valid) begin
        if (!s.rs_flush) begin
          s5               = int'(k % DEPTH);
          // The redirected entry is trained, so it loses its quiet bit
          slot[s5].meta[`AF_META_QUIET] = 0;
          slot[s5].end_off = s.rs_exit.pc_off;
          slot[s5].taken   = s.rs_exit.taken;
          slot[s5].kind    = s.rs_exit.kind;
          slot[s5].target  = s.rs_exit.target;
          tail             = k + 1;
        end else if (written) begin
          tail = k;
        end
        verified        = tail;
        fetch           = tail + 1;
        prefetch        = tail + 1;
        restart_pending = 1;
      end else begin
        fetch    = fetch + s.fetch_take;
        prefetch = prefetch + s.pf_take;
        if (prefetch < fetch) prefetch = fetch;
        // Passed entries take their quiet bits, also ahead of an override
        for (int i = 0; i < int'(s.verify); i++)
          slot[int'((verified + i) % DEPTH)].meta[`AF_META_QUIET] = s.verify_quiet[i];
        if (s.ovr_valid) begin
          j                = pos_of_ptr(s.ovr_idx);
          s5               = int'(j % DEPTH);
          slot[s5].end_off = s.ovr.end_off;
          slot[s5].taken   = s.ovr.taken;
          slot[s5].kind    = s.ovr.kind;
          slot[s5].target  = s.ovr.target;
          slot[s5].meta    = s.ovr.meta;
          tail             = j + 1;
          verified         = j + 1;
          if (prefetch > tail) prefetch = tail;
        end else begin
          verified = verified + s.verify;
        end
        // P1's pair follows the tail, or the overridden entry
        for (int i = 0; i < 2; i++) begin
          if (s.wr_valid[i]) begin
            if (tail - head >= DEPTH) violation("write over a live entry");
            s5        = int'(tail % DEPTH);
            slot[s5]  = s.wr[i];
            known[s5] = 1;
            tail++;
            written         = 1;
            restart_pending = 0;
          end
        end
      end

      if (updq.size() > max_updq) max_updq = updq.size();
      if (live() > max_live) max_live = live();
    endfunction

  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
