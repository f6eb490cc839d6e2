// Return stack reference model

package ras_model_pkg;

  localparam int PC_W = 39;
  localparam int DEPTH = 32;
  localparam int SLOTS = 64;

  typedef enum bit [1:0] {
    OP_NONE = 2'd0,
    OP_PUSH = 2'd1,
    OP_POP  = 2'd2
  } ras_op_t;

  // Field order follows the checkpoint layout (sp on top, top at bit 0)
  typedef struct packed {
    bit [4:0] sp;
    bit [6:0] wptr;
    bit [6:0] top;
  } ckpt_t;

  class ras_model;
    bit    [PC_W-1:0] stack       [DEPTH];
    bit    [     4:0] commit_sp;
    bit    [PC_W-1:0] slot_addr   [SLOTS];
    bit    [     6:0] slot_link   [SLOTS];
    bit               slot_linked [SLOTS];
    bit    [     6:0] bos;
    ckpt_t            state;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (stack[i]) stack[i] = '0;
      foreach (slot_addr[i]) slot_addr[i] = '0;
      foreach (slot_link[i]) slot_link[i] = '0;
      foreach (slot_linked[i]) slot_linked[i] = 1'b0;
      commit_sp = '0;
      bos       = '0;
      state     = '0;
    endfunction

    function bit live(bit [6:0] top, bit [6:0] wptr);
      bit [6:0] top_dist;
      bit [6:0] used;
      top_dist = top - bos;
      used     = wptr - bos;
      return top_dist < used;
    endfunction

    function bit [PC_W-1:0] top_addr(ckpt_t c);
      if (live(c.top, c.wptr)) return slot_addr[c.top[5:0]];
      return stack[c.sp];
    endfunction

    // Apply one operation to a checkpoint; a push writes its slot only when asked
    function ckpt_t apply(ckpt_t c, ras_op_t op, bit [PC_W-1:0] addr, bit write_slot);
      ckpt_t n;
      n = c;
      case (op)
        OP_PUSH: begin
          if (write_slot) begin
            slot_addr[c.wptr[5:0]]   = addr;
            slot_link[c.wptr[5:0]]   = c.top;
            slot_linked[c.wptr[5:0]] = live(c.top, c.wptr);
          end
          n.top  = c.wptr;
          n.wptr = c.wptr + 7'd1;
          n.sp   = c.sp + 5'd1;
        end
        OP_POP: begin
          n.sp = c.sp - 5'd1;
          if (live(c.top, c.wptr) && slot_linked[c.top[5:0]]) n.top = slot_link[c.top[5:0]];
          else n.top = c.wptr;
        end
        default: ;
      endcase
      return n;
    endfunction

    function bit [PC_W-1:0] second_addr(ckpt_t c);
      return top_addr(apply(c, OP_POP, '0, 1'b0));
    endfunction


    // Free the oldest slot after its push has committed
    function void free_slot();
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_linked[s] && slot_link[s] == bos) slot_linked[s] = 1'b0;
      end
      if (state.top == bos) state.top = state.wptr;
      bos = bos + 7'd1;
    endfunction

    // One clock edge: speculative state first, then the committed records
    function void clock(bit p1_valid, ras_op_t p1_op[2], bit [PC_W-1:0] p1_addr[2], bit fix_valid,
                        ckpt_t fix_ckpt, ras_op_t fix_op, bit [PC_W-1:0] fix_addr,
                        ras_op_t cmt_op[2], bit [PC_W-1:0] cmt_addr[2]);
      if (fix_valid) begin
        state = apply(fix_ckpt, fix_op, fix_addr, 1'b1);
      end else if (p1_valid) begin
        state = apply(state, p1_op[0], p1_addr[0], 1'b1);
        state = apply(state, p1_op[1], p1_addr[1], 1'b1);
      end

      for (int r = 0; r < 2; r++) begin
        if (cmt_op[r] == OP_PUSH) begin
          commit_sp        = commit_sp + 5'd1;
          stack[commit_sp] = cmt_addr[r];
          free_slot();
        end else if (cmt_op[r] == OP_POP) begin
          commit_sp = commit_sp - 5'd1;
        end
      end
    endfunction
  endclass

endpackage
