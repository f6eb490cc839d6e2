// Micro-op cache replacement state of one bank

`include "af_defines.vh"

module af_uc_replace (
    input wire clk,
    input wire rst_n,

    // Hits of one result cycle, both in one set, applied in the next cycle
    input wire [               1:0] hit_valid,
    input wire [  `AF_UC_SET_W-1:0] hit_set,
    input wire [  `AF_UC_SET_W-1:0] hit_set_next,
    input wire [2*`AF_UC_WAY_W-1:0] hit_first,
    input wire [               1:0] hit_two,
    input wire [2*`AF_UC_WAY_W-1:0] hit_second,

    // Choice for the fill at the back of the fill sequence, from its set's
    // row captured in its compare cycle
    input  wire                               fill_capture,
    input  wire [           `AF_UC_SET_W-1:0] fill_set,
    input  wire                               choice_two,
    input  wire [            `AF_UC_WAYS-1:0] fill_row_valid,
    input  wire [`AF_UC_WAYS*`AF_UC_WAYS-1:0] fill_partner,
    input  wire [           `AF_UC_ESC_W-1:0] escape,
    input  wire                               coarse_en,
    output wire [            `AF_UC_WAYS-1:0] victim_first,
    output wire [            `AF_UC_WAYS-1:0] victim_second,
    output wire [            `AF_UC_WAYS-1:0] victim_freed,

    // The chosen fill moves on to its write, written in this cycle into the
    // ways chosen before
    input wire                    fill_advance,
    input wire                    fill_valid,
    input wire                    fill_two,
    input wire [`AF_UC_WAY_W-1:0] fill_first,
    input wire [`AF_UC_WAY_W-1:0] fill_second
);

  localparam WAYS = `AF_UC_WAYS;
  localparam WAY_W = `AF_UC_WAY_W;
  localparam SETS = `AF_UC_SETS;
  localparam ROW_W = WAYS * WAY_W;
  localparam TOUCHES = 4;

  integer set_index;
  integer row_way;
  integer other_way;
  integer third_way;
  integer way_index;
  integer step;

  // Victim order key: class in bits 4:3 (invalid, escape candidate, other),
  // then way number, fill-stack position or inverted rank
  function [5*WAYS-1:0] victim_keys;
    input [WAYS-1:0] row_valid;
    input [ROW_W-1:0] row_pos;
    input [ROW_W-1:0] row_rank;
    input [WAYS-1:0] row_hit;
    input [WAY_W-1:0] esc;
    input use_escape;
    integer i;
    reg [WAY_W-1:0] pos;
    reg [WAY_W-1:0] rank;
    begin
      for (i = 0; i < WAYS; i = i + 1) begin
        pos  = row_pos[i*WAY_W+:WAY_W];
        rank = row_rank[i*WAY_W+:WAY_W];
        if (!row_valid[i]) begin
          victim_keys[i*5+:5] = {2'd0, i[WAY_W-1:0]};
        end else if (use_escape && pos >= esc && !row_hit[i]) begin
          victim_keys[i*5+:5] = {2'd1, pos};
        end else begin
          victim_keys[i*5+:5] = {2'd2, ~rank};
        end
      end
    end
  endfunction


  // Move ways to the front of an order, one after another: the last one
  // named ends at 0, and every other way moves back by the number of moved
  // ways that were behind it
  function [ROW_W-1:0] move_front;
    input [ROW_W-1:0] order;
    input [TOUCHES-1:0] moved_valid;
    input [TOUCHES*WAY_W-1:0] moved_way;
    integer i;
    integer j;
    integer k;
    reg [TOUCHES-1:0] last;
    reg [WAYS-1:0] moved;
    reg [TOUCHES*WAY_W-1:0] moved_order;
    reg [WAY_W-1:0] shift;
    begin
      // Keep each way's last move, and the order it had before
      for (k = 0; k < TOUCHES; k = k + 1) begin
        last[k] = moved_valid[k];
        for (j = k + 1; j < TOUCHES; j = j + 1) begin
          if (moved_valid[j] && moved_way[j*WAY_W+:WAY_W] == moved_way[k*WAY_W+:WAY_W]) begin
            last[k] = 1'b0;
          end
        end
        moved_order[k*WAY_W+:WAY_W] = order[moved_way[k*WAY_W+:WAY_W]*WAY_W+:WAY_W];
      end
      moved = {WAYS{1'b0}};
      for (k = 0; k < TOUCHES; k = k + 1) begin
        if (moved_valid[k]) begin
          moved[moved_way[k*WAY_W+:WAY_W]] = 1'b1;
        end
      end

      // Count the moved ways after a moved way, or ahead of one that stays
      for (i = 0; i < WAYS; i = i + 1) begin
        shift = {WAY_W{1'b0}};
        for (k = 0; k < TOUCHES; k = k + 1) begin
          if (last[k] && moved_way[k*WAY_W+:WAY_W] != i[WAY_W-1:0]) begin
            if (moved[i]) begin
              for (j = 0; j < k; j = j + 1) begin
                if (last[j] && moved_way[j*WAY_W+:WAY_W] == i[WAY_W-1:0]) begin
                  shift = shift + 1'b1;
                end
              end
            end else if (moved_order[k*WAY_W+:WAY_W] > order[i*WAY_W+:WAY_W]) begin
              shift = shift + 1'b1;
            end
          end
        end
        move_front[i*WAY_W+:WAY_W] = moved[i] ? shift : order[i*WAY_W+:WAY_W] + shift;
      end
    end
  endfunction

  // Ways whose fill-stack position changes when `moved` go to the top
  function [WAYS-1:0] pushed_down;
    input [ROW_W-1:0] row_pos;
    input [TOUCHES-1:0] moved_valid;
    input [TOUCHES*WAY_W-1:0] moved_way;
    integer i;
    integer k;
    reg [WAY_W-1:0] top;
    begin
      pushed_down = {WAYS{1'b0}};
      for (k = 0; k < TOUCHES; k = k + 1) begin
        if (moved_valid[k]) begin
          top = row_pos[moved_way[k*WAY_W+:WAY_W]*WAY_W+:WAY_W];
          for (i = 0; i < WAYS; i = i + 1) begin
            if (row_pos[i*WAY_W+:WAY_W] < top) begin
              pushed_down[i] = 1'b1;
            end
          end
          pushed_down[moved_way[k*WAY_W+:WAY_W]] = 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------

  reg [SETS*ROW_W-1:0] pos_reg;
  reg [SETS*ROW_W-1:0] rank_reg;
  reg [SETS*WAYS-1:0] hit_reg;

  // Hit row, read below a cycle ahead
  reg [ROW_W-1:0] hit_row_rank;
  reg [WAYS-1:0] hit_row_hit;

  // Touch the second way, then the first, of lookup 0 and then lookup 1
  wire [TOUCHES-1:0] touch_valid = {
    hit_valid[1], hit_valid[1] & hit_two[1], hit_valid[0], hit_valid[0] & hit_two[0]
  };
  wire [TOUCHES*WAY_W-1:0] touch_way = {
    hit_first[WAY_W+:WAY_W], hit_second[WAY_W+:WAY_W], hit_first[0+:WAY_W], hit_second[0+:WAY_W]
  };

  reg [ROW_W-1:0] hit_new_rank;
  reg [WAYS-1:0] hit_new_hit;

  always @(*) begin
    hit_new_rank = move_front(hit_row_rank, touch_valid, touch_way);
    hit_new_hit  = hit_row_hit;
    for (step = 0; step < TOUCHES; step = step + 1) begin
      if (touch_valid[step]) begin
        hit_new_hit[touch_way[step*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  // Capture the fill's row in its compare cycle, with a hit written in that
  // cycle. No later hit of the bank is written up to the fill's write,
  // because the bank takes no lookup from the fill's probe on.
  reg [`AF_UC_SET_W-1:0] choice_set;
  reg [ROW_W-1:0] choice_pos;
  reg [ROW_W-1:0] choice_rank;
  reg [WAYS-1:0] choice_hit;
  reg [`AF_UC_SET_W-1:0] write_set;
  reg [ROW_W-1:0] write_pos;
  reg [ROW_W-1:0] write_rank;
  reg [WAYS-1:0] write_hit;
  wire capture_hit = hit_valid != 2'b00 && hit_set == fill_set;

  always @(posedge clk) begin
    if (fill_capture) begin
      choice_set  <= fill_set;
      choice_pos  <= pos_reg[fill_set*ROW_W+:ROW_W];
      choice_rank <= capture_hit ? hit_new_rank : rank_reg[fill_set*ROW_W+:ROW_W];
      choice_hit  <= capture_hit ? hit_new_hit : hit_reg[fill_set*WAYS+:WAYS];
    end
  end

  // Hand the row on to the write stage
  always @(posedge clk) begin
    if (fill_advance) begin
      write_set  <= choice_set;
      write_pos  <= choice_pos;
      write_rank <= choice_rank;
      write_hit  <= choice_hit;
    end
  end

  // Choose both ways at once. When the first way evicts a valid two-way
  // entry, every other way was valid, so the freed way is the only invalid
  // one and becomes the second choice.
  wire [5*WAYS-1:0] keys = victim_keys(
      fill_row_valid, choice_pos, choice_rank, choice_hit, escape, coarse_en
  );
  reg [WAYS-1:0] first_onehot;
  reg [WAYS-1:0] next_onehot;
  reg [WAYS-1:0] smaller;
  reg [WAYS-1:0] first_freed;
  reg [WAYS-1:0] second_freed;
  reg two_smaller;

  always @(*) begin
    // The first way has no smaller key, the next exactly one
    for (row_way = 0; row_way < WAYS; row_way = row_way + 1) begin
      for (other_way = 0; other_way < WAYS; other_way = other_way + 1) begin
        smaller[other_way] = other_way != row_way && keys[other_way*5+:5] < keys[row_way*5+:5];
      end
      two_smaller = 1'b0;
      for (other_way = 0; other_way < WAYS; other_way = other_way + 1) begin
        for (third_way = other_way + 1; third_way < WAYS; third_way = third_way + 1) begin
          two_smaller = two_smaller | (smaller[other_way] & smaller[third_way]);
        end
      end
      first_onehot[row_way] = smaller == {WAYS{1'b0}};
      next_onehot[row_way]  = smaller != {WAYS{1'b0}} && !two_smaller;
    end

    // Other way of the first way's entry
    first_freed = {WAYS{1'b0}};
    for (row_way = 0; row_way < WAYS; row_way = row_way + 1) begin
      if (first_onehot[row_way]) begin
        first_freed = first_freed | fill_partner[row_way*WAYS+:WAYS];
      end
    end
  end

  wire [WAYS-1:0] second_onehot = first_freed != {WAYS{1'b0}} ? first_freed : next_onehot;

  // Other way of the second way's entry, when the second way was valid
  always @(*) begin
    second_freed = {WAYS{1'b0}};
    for (third_way = 0; third_way < WAYS; third_way = third_way + 1) begin
      if (next_onehot[third_way] && choice_two && first_freed == {WAYS{1'b0}}) begin
        second_freed = second_freed | fill_partner[third_way*WAYS+:WAYS];
      end
    end
  end

  assign victim_first  = first_onehot;
  assign victim_second = second_onehot;
  assign victim_freed  = first_freed | second_freed;

  // The second way goes to the top first, so the first way ends at 0
  wire [TOUCHES-1:0] fill_moved_valid = {2'b00, 1'b1, fill_two};
  wire [TOUCHES*WAY_W-1:0] fill_moved_way = {{2 * WAY_W{1'b0}}, fill_first, fill_second};

  reg [ROW_W-1:0] fill_new_pos;
  reg [ROW_W-1:0] fill_new_rank;
  reg [WAYS-1:0] fill_new_hit;

  always @(*) begin
    fill_new_pos  = move_front(write_pos, fill_moved_valid, fill_moved_way);
    fill_new_rank = move_front(write_rank, fill_moved_valid, fill_moved_way);
    fill_new_hit  = write_hit & ~pushed_down(write_pos, fill_moved_valid, fill_moved_way);
  end

  // Read the row of the set that the next cycle's hits name, with the writes
  // of this cycle applied, so that no row select precedes the hit update
  always @(posedge clk) begin
    if (fill_valid && write_set == hit_set_next) begin
      hit_row_rank <= fill_new_rank;
      hit_row_hit  <= fill_new_hit;
    end else if (hit_valid != 2'b00 && hit_set == hit_set_next) begin
      hit_row_rank <= hit_new_rank;
      hit_row_hit  <= hit_new_hit;
    end else begin
      hit_row_rank <= rank_reg[hit_set_next*ROW_W+:ROW_W];
      hit_row_hit  <= hit_reg[hit_set_next*WAYS+:WAYS];
    end
  end

  // Write back
  always @(posedge clk) begin
    if (!rst_n) begin
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
          pos_reg[(set_index*WAYS+way_index)*WAY_W+:WAY_W]  <= way_index[WAY_W-1:0];
          rank_reg[(set_index*WAYS+way_index)*WAY_W+:WAY_W] <= way_index[WAY_W-1:0];
        end
      end
      hit_reg <= {SETS * WAYS{1'b0}};
    end else begin
      if (hit_valid != 2'b00) begin
        rank_reg[hit_set*ROW_W+:ROW_W] <= hit_new_rank;
        hit_reg[hit_set*WAYS+:WAYS]    <= hit_new_hit;
      end
      if (fill_valid) begin
        pos_reg[write_set*ROW_W+:ROW_W]  <= fill_new_pos;
        rank_reg[write_set*ROW_W+:ROW_W] <= fill_new_rank;
        hit_reg[write_set*WAYS+:WAYS]    <= fill_new_hit;
      end
    end
  end

endmodule
