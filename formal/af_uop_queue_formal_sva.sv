// Micro-op queue formal properties for the simulator

`include "af_defines.vh"

module af_uop_queue_formal_sva (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               rs_valid,
    input logic                               rs_internal,
    input logic                                 any_write,
    input logic [          2*`AF_DEC_LANES-1:0] keep,
    input logic [2*`AF_DEC_LANES*`AF_UOP_W-1:0] in_uop,
    input logic [          `AF_DEC_LANES-1:0] m_uop_valid,
    input logic                               m_uop_ready,
    input logic [`AF_DEC_LANES*`AF_UOP_W-1:0] m_uop_data
);

  localparam int L = `AF_DEC_LANES;
  localparam int U = `AF_UOP_W;

  // Ready cycles from acceptance to transfer, as in the formal proof
  localparam int LEAVE_BOUND = 13;

  typedef struct packed {
    logic [U-1:0] uop;
    int           stamp;
  } accepted_t;

  accepted_t accepted[$];
  int        ready_cycles;
  logic      transfer;
  logic      order_match;
  logic      within_bound;

  assign transfer = m_uop_valid[0] && m_uop_ready;

  // Record accepted micro-ops and retire delivered ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted.delete();
      ready_cycles <= 0;
    end else begin
      ready_cycles <= ready_cycles + int'(m_uop_ready);
      if (transfer) begin
        for (int lane = 0; lane < L; lane++) begin
          if (m_uop_valid[lane] && accepted.size() != 0) void'(accepted.pop_front());
        end
      end
      if (rs_valid && !rs_internal) begin
        accepted.delete();
      end else if (any_write) begin
        for (int lane = 0; lane < 2 * L; lane++) begin
          if (keep[lane]) begin
            accepted.push_back('{uop: in_uop[lane*U+:U], stamp: ready_cycles + int'(m_uop_ready)});
          end
        end
      end
    end
  end

  // Delivered lanes are the oldest accepted micro-ops, in order
  always_comb begin
    int position;
    order_match = 1'b1;
    position    = 0;
    for (int lane = 0; lane < L; lane++) begin
      if (transfer && m_uop_valid[lane]) begin
        if (position >= accepted.size() || m_uop_data[lane*U+:U] !== accepted[position].uop) begin
          order_match = 1'b0;
        end
        position++;
      end
    end
  end

  // The oldest waiting micro-op has seen fewer ready cycles than the bound
  always_comb begin
    within_bound = (accepted.size() == 0) || (ready_cycles - accepted[0].stamp < LEAVE_BOUND);
  end

  a_uop_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_match)
  else $error("af_uop_queue_formal_sva: micro-op lost, duplicated or out of order");

  a_uop_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) within_bound)
  else $error("af_uop_queue_formal_sva: micro-op waited past the bound");

endmodule

bind af_uop_queue af_uop_queue_formal_sva u_formal_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .rs_valid   (rs_valid),
    .rs_internal(rs_internal),
    .any_write  (any_write),
    .keep       (keep),
    .in_uop     (in_uop),
    .m_uop_valid(m_uop_valid),
    .m_uop_ready(m_uop_ready),
    .m_uop_data (m_uop_data)
);
