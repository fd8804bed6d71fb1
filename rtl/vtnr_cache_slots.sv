// =============================================================================
// vtnr_cache_slots.sv : tile slots, window table and walker
// =============================================================================

module vtnr_cache_slots
  import vtnr_pkg::*;
  import vtnr_cache_pkg::*;
#(
    parameter  int unsigned TILES        = CACHE_TILES,
    parameter  int unsigned HANDLES      = NUM_HANDLES,
    parameter  int unsigned PORTS        = 2,
    localparam int unsigned BANK_SLOTS   = TILES / CACHE_BANKS,
    localparam int unsigned INDEX_W      = $clog2(BANK_SLOTS),
    localparam int unsigned HANDLE_IDX_W = $clog2(HANDLES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // window table ring
    output logic                    o_table_full,
    output logic [HANDLE_IDX_W-1:0] o_next_handle,
    input  logic                    i_take,

    // window walks, in handle order
    input  logic                 i_walk_valid,
    output logic                 o_walk_ready,
    input  logic    [ CTX_W-1:0] i_walk_ctx,
    input  logic    [SLOT_W-1:0] i_walk_slot,
    input  window_t              i_walk_window,

    // refill requests
    output logic                    o_fill_valid,
    input  logic                    i_fill_ready,
    output logic      [  CTX_W-1:0] o_fill_ctx,
    output tile_tag_t               o_fill_tag,
    output logic                    o_fill_bank,
    output logic      [INDEX_W-1:0] o_fill_index,

    // refill beats and completions
    input logic               i_beat_valid,
    input logic               i_beat_bank,
    input logic [INDEX_W-1:0] i_beat_index,
    input logic               i_done_valid,
    input logic               i_done_poison,

    // releases, oldest handle first
    input  logic                    i_release_valid,
    output logic                    o_release_ready,
    input  logic [HANDLE_IDX_W-1:0] i_release_handle,

    // frame slot allocated for writing
    input logic              i_slot_alloc_valid,
    input logic [SLOT_W-1:0] i_slot_alloc,

    // window lookups of the read ports
    input  logic    [PORTS-1:0][HANDLE_IDX_W-1:0]                              i_look_handle,
    output logic    [PORTS-1:0]                                                o_look_walked,
    output window_t [PORTS-1:0]                                                o_look_window,
    output logic    [PORTS-1:0][    WIN_ROWS-1:0][WIN_STRIPS-1:0][INDEX_W-1:0] o_look_index,

    // tile lookups of the read ports, one per bank
    input  logic        [PORTS-1:0][CACHE_BANKS-1:0][INDEX_W-1:0] i_tile_index,
    output tile_state_e [PORTS-1:0][CACHE_BANKS-1:0]              o_tile_state,
    output logic        [PORTS-1:0][CACHE_BANKS-1:0]              o_tile_poison
);

  localparam int unsigned BANKS = CACHE_BANKS;
  localparam int unsigned PIN_W = $clog2(HANDLES + 1);
  localparam int unsigned LIVE_W = $clog2(HANDLES + 1);
  localparam int unsigned GROUP = (BANK_SLOTS >= 8) ? 8 : BANK_SLOTS;
  localparam int unsigned GROUPS = BANK_SLOTS / GROUP;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned SUB_W = $clog2(GROUP);

  typedef logic [BANK_SLOTS-1:0] slot_mask_t;

  // Lowest set bit, found in groups of eight so the encoder stays shallow.
  function automatic logic [INDEX_W-1:0] lowest_set(input slot_mask_t bits);
    logic [ GROUPS-1:0]            group_any;
    logic [ GROUPS-1:0][SUB_W-1:0] group_sub;
    logic [GROUP_W-1:0]            group;
    logic [  SUB_W-1:0]            sub;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = bits[g*GROUP+:GROUP] != '0;
      group_sub[g] = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (bits[g*GROUP+i]) begin
          group_sub[g] = SUB_W'(i);
        end
      end
    end
    group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group = GROUP_W'(g);
      end
    end
    sub = group_sub[group];
    if (GROUPS > 1) begin
      return INDEX_W'({group, sub});
    end else begin
      return INDEX_W'(sub);
    end
  endfunction

  // Matches are one-hot, so the index is the OR of the set positions.
  function automatic logic [INDEX_W-1:0] onehot_index(input slot_mask_t bits);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < BANK_SLOTS; i++) begin
      if (bits[i]) begin
        index = index | INDEX_W'(i);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Slot state
  // ===========================================================================

  tile_tag_t               tag_r     [BANKS][BANK_SLOTS];
  tile_state_e             state_r   [BANKS][BANK_SLOTS];
  logic                    poison_r  [BANKS][BANK_SLOTS];
  logic        [PIN_W-1:0] pin_r     [BANKS][BANK_SLOTS];
  slot_mask_t  [BANKS-1:0] free;
  slot_mask_t  [BANKS-1:0] alloc_hit;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < BANK_SLOTS; i++) begin
        free[b][i] = (pin_r[b][i] == '0) && (state_r[b][i] != TILE_PENDING);
        alloc_hit[b][i] = i_slot_alloc_valid && (state_r[b][i] != TILE_EMPTY) &&
                          (tag_r[b][i].slot == i_slot_alloc);
      end
    end
  end

  // ===========================================================================
  // Window table
  // ===========================================================================

  window_t                                                 window_r     [HANDLES];
  logic    [    WIN_ROWS-1:0][WIN_STRIPS-1:0][INDEX_W-1:0] index_r      [HANDLES];
  logic    [     HANDLES-1:0]                              walked_r;
  logic    [HANDLE_IDX_W-1:0]                              alloc_ptr_r;
  logic    [HANDLE_IDX_W-1:0]                              walk_ptr_r;
  logic    [HANDLE_IDX_W-1:0]                              oldest_r;
  logic    [      LIVE_W-1:0]                              live_r;
  logic                                                    release_done;

  assign o_table_full  = (live_r == LIVE_W'(HANDLES));
  assign o_next_handle = alloc_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      live_r      <= '0;
    end else begin
      if (i_take) begin
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end
      case ({
        i_take, release_done
      })
        2'b10:   live_r <= live_r + 1'b1;
        2'b01:   live_r <= live_r - 1'b1;
        default: live_r <= live_r;
      endcase
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_look
    assign o_look_walked[p] = walked_r[i_look_handle[p]];
    assign o_look_window[p] = window_r[i_look_handle[p]];
    assign o_look_index[p]  = index_r[i_look_handle[p]];
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      assign o_tile_state[p][b]  = state_r[b][i_tile_index[p][b]];
      assign o_tile_poison[p][b] = poison_r[b][i_tile_index[p][b]];
    end
  end

  // ===========================================================================
  // Walker tile order
  // ===========================================================================

  logic                                       walk_active_r;
  logic       [HANDLE_IDX_W-1:0]              walk_handle_r;
  logic       [       CTX_W-1:0]              walk_ctx_r;
  logic       [      SLOT_W-1:0]              walk_slot_r;
  window_t                                    walk_window_r;
  logic       [ WIN_STRIP_W-1:0]              walk_strip_r;
  logic       [   WIN_ROW_W-1:0]              walk_row_r;
  logic                                       walk_last;
  logic                                       walk_step;
  logic                                       walk_take;

  // tile in the compare stage
  logic                                       t1_valid_r;
  tile_tag_t                                  t1_tag_r;
  logic       [HANDLE_IDX_W-1:0]              t1_handle_r;
  logic       [       CTX_W-1:0]              t1_ctx_r;
  logic       [ WIN_STRIP_W-1:0]              t1_strip_r;
  logic       [   WIN_ROW_W-1:0]              t1_row_r;
  logic                                       t1_last_r;
  logic                                       t1_bank;
  logic                                       t1_move;

  // tile in the decide stage
  logic                                       t2_valid_r;
  tile_tag_t                                  t2_tag_r;
  logic       [HANDLE_IDX_W-1:0]              t2_handle_r;
  logic       [       CTX_W-1:0]              t2_ctx_r;
  logic       [ WIN_STRIP_W-1:0]              t2_strip_r;
  logic       [   WIN_ROW_W-1:0]              t2_row_r;
  logic                                       t2_last_r;
  slot_mask_t                                 match_r;
  logic                                       t2_bank;
  logic                                       t2_hit;
  logic                                       t2_take;
  logic                                       t2_done;
  logic       [     INDEX_W-1:0]              t2_index;

  // free candidate of each bank
  logic       [       BANKS-1:0]              cand_valid_r;
  logic       [       BANKS-1:0][INDEX_W-1:0] cand_r;
  logic       [       BANKS-1:0]              cand_free;

  assign o_walk_ready = !walk_active_r;
  assign walk_take = i_walk_valid && !walk_active_r;
  assign walk_last    = (walk_strip_r == walk_window_r.last_strip) &&
                        (walk_row_r == walk_window_r.last_row);
  assign walk_step = walk_active_r && (!t1_valid_r || t1_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_active_r <= 1'b0;
      walk_ptr_r    <= '0;
    end else if (walk_take) begin
      walk_active_r <= 1'b1;
    end else if (walk_step && walk_last) begin
      walk_active_r <= 1'b0;
      walk_ptr_r    <= walk_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_take) begin
      walk_handle_r <= walk_ptr_r;
      walk_ctx_r    <= i_walk_ctx;
      walk_slot_r   <= i_walk_slot;
      walk_window_r <= i_walk_window;
      walk_strip_r  <= '0;
      walk_row_r    <= '0;
    end else if (walk_step) begin
      if (walk_strip_r == walk_window_r.last_strip) begin
        walk_strip_r <= '0;
        walk_row_r   <= walk_row_r + 1'b1;
      end else begin
        walk_strip_r <= walk_strip_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Walker compare stage
  // ===========================================================================

  slot_mask_t match_nxt;

  assign t1_bank = t1_tag_r.strip[0];
  assign t1_move = t1_valid_r && (!t2_valid_r || t2_done);

  // The decide stage may retag a slot of this bank in the same cycle, so its
  // old tag is dropped from the match and its new tag is forwarded.
  always_comb begin
    for (int i = 0; i < BANK_SLOTS; i++) begin
      match_nxt[i] = (state_r[t1_bank][i] != TILE_EMPTY) && !alloc_hit[t1_bank][i] &&
                     (tag_r[t1_bank][i] == t1_tag_r);
    end
    if (t2_take && (t2_bank == t1_bank)) begin
      match_nxt[cand_r[t2_bank]] = (t2_tag_r == t1_tag_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
    end else if (walk_step) begin
      t1_valid_r <= 1'b1;
    end else if (t1_move) begin
      t1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_step) begin
      t1_tag_r.slot  <= walk_slot_r;
      t1_tag_r.strip <= walk_window_r.first_strip + STRIP_W'(walk_strip_r);
      t1_tag_r.row   <= walk_window_r.first_row + TILE_ROW_W'(walk_row_r);
      t1_handle_r    <= walk_handle_r;
      t1_ctx_r       <= walk_ctx_r;
      t1_strip_r     <= walk_strip_r;
      t1_row_r       <= walk_row_r;
      t1_last_r      <= walk_last;
    end
  end

  // ===========================================================================
  // Walker decide stage
  // ===========================================================================

  assign t2_bank = t2_tag_r.strip[0];
  assign t2_hit  = match_r != '0;

  for (genvar b = 0; b < BANKS; b++) begin : g_cand_free
    assign cand_free[b] = free[b][cand_r[b]];
  end

  assign o_fill_valid = t2_valid_r && !t2_hit && cand_valid_r[t2_bank] && cand_free[t2_bank];
  assign o_fill_ctx = t2_ctx_r;
  assign o_fill_tag = t2_tag_r;
  assign o_fill_bank = t2_bank;
  assign o_fill_index = cand_r[t2_bank];

  assign t2_take = o_fill_valid && i_fill_ready;
  assign t2_done = t2_valid_r && (t2_hit || t2_take);
  assign t2_index = t2_hit ? onehot_index(match_r) : cand_r[t2_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t2_valid_r <= 1'b0;
    end else if (t1_move) begin
      t2_valid_r <= 1'b1;
    end else if (t2_done) begin
      t2_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_move) begin
      t2_tag_r    <= t1_tag_r;
      t2_handle_r <= t1_handle_r;
      t2_ctx_r    <= t1_ctx_r;
      t2_strip_r  <= t1_strip_r;
      t2_row_r    <= t1_row_r;
      t2_last_r   <= t1_last_r;
      match_r     <= match_nxt;
    end
  end

  // ===========================================================================
  // Free candidates
  // ===========================================================================

  // Each bank keeps the next free slot after its last pick in a register. The
  // search excludes the held candidate, so a pick in this cycle leaves a fresh
  // one for the next. A candidate that was pinned meanwhile fails the check at
  // the decide stage and is replaced.
  for (genvar b = 0; b < BANKS; b++) begin : g_cand
    slot_mask_t               pool;
    slot_mask_t               upper;
    logic       [INDEX_W-1:0] next;
    logic                     found;
    logic                     renew;

    always_comb begin
      for (int i = 0; i < BANK_SLOTS; i++) begin
        pool[i]  = free[b][i] && !(cand_valid_r[b] && (cand_r[b] == INDEX_W'(i)));
        upper[i] = pool[i] && (INDEX_W'(i) > cand_r[b]);
      end
      found = pool != '0;
      next  = (upper != '0) ? lowest_set(upper) : lowest_set(pool);
      renew = !cand_valid_r[b] || !cand_free[b] || (t2_take && (t2_bank == 1'(b)));
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cand_valid_r[b] <= 1'b0;
        cand_r[b]       <= '0;
      end else if (renew) begin
        cand_valid_r[b] <= found;
        cand_r[b]       <= next;
      end
    end
  end

  // ===========================================================================
  // Releases
  // ===========================================================================

  logic                    release_busy_r;
  logic [HANDLE_IDX_W-1:0] release_handle_r;
  logic [ WIN_STRIP_W-1:0] release_strip_r;
  logic [   WIN_ROW_W-1:0] release_row_r;
  logic                    release_parity;
  logic [ WIN_STRIP_W-1:0] release_last_strip;
  logic [   WIN_ROW_W-1:0] release_last_row;
  logic                    release_step;
  logic                    release_last;
  logic                    unpin_valid_r;
  logic                    unpin_bank_r;
  logic [     INDEX_W-1:0] unpin_index_r;

  assign o_release_ready = !release_busy_r;
  assign release_parity = window_r[release_handle_r].first_strip[0];
  assign release_last_strip = window_r[release_handle_r].last_strip;
  assign release_last_row = window_r[release_handle_r].last_row;
  assign release_step = release_busy_r && walked_r[release_handle_r];
  assign release_last    = (release_strip_r == release_last_strip) &&
                           (release_row_r == release_last_row);
  assign release_done = release_step && release_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_busy_r <= 1'b0;
      oldest_r       <= '0;
      unpin_valid_r  <= 1'b0;
    end else begin
      unpin_valid_r <= release_step;
      if (i_release_valid && o_release_ready) begin
        release_busy_r <= 1'b1;
      end else if (release_done) begin
        release_busy_r <= 1'b0;
        oldest_r       <= oldest_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release_valid && o_release_ready) begin
      release_handle_r <= i_release_handle;
      release_strip_r  <= '0;
      release_row_r    <= '0;
    end else if (release_step) begin
      if (release_strip_r == release_last_strip) begin
        release_strip_r <= '0;
        release_row_r   <= release_row_r + 1'b1;
      end else begin
        release_strip_r <= release_strip_r + 1'b1;
      end
    end
  end

  // strip select padded to a power of two
  logic [2**WIN_STRIP_W-1:0][INDEX_W-1:0] release_row_index;

  always_comb begin
    release_row_index = '0;
    for (int s = 0; s < WIN_STRIPS; s++) begin
      release_row_index[s] = index_r[release_handle_r][release_row_r][s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_step) begin
      unpin_bank_r  <= release_parity ^ release_strip_r[0];
      unpin_index_r <= release_row_index[release_strip_r];
    end
  end

  // ===========================================================================
  // Table update
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walked_r <= '0;
    end else begin
      if (t2_done && t2_last_r) begin
        walked_r[t2_handle_r] <= 1'b1;
      end
      if (release_done) begin
        walked_r[release_handle_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_take) begin
      window_r[walk_ptr_r] <= i_walk_window;
    end
    for (int s = 0; s < WIN_STRIPS; s++) begin
      if (t2_done && (t2_strip_r == WIN_STRIP_W'(s))) begin
        index_r[t2_handle_r][t2_row_r][s] <= t2_index;
      end
    end
  end

  // ===========================================================================
  // Slot update
  // ===========================================================================

  // A refill completes in the order the walker queued it, so the fill unit
  // names the slot of each beat and the last beat carries the result.
  logic [BANKS-1:0][BANK_SLOTS-1:0] pin_up;
  logic [BANKS-1:0][BANK_SLOTS-1:0] pin_down;
  logic [BANKS-1:0][BANK_SLOTS-1:0] retag;
  logic [BANKS-1:0][BANK_SLOTS-1:0] filled;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < BANK_SLOTS; i++) begin
        retag[b][i] = t2_take && (t2_bank == 1'(b)) && (cand_r[b] == INDEX_W'(i));
        pin_up[b][i] = t2_valid_r && (t2_bank == 1'(b)) && ((t2_hit && match_r[i]) || retag[b][i]);
        pin_down[b][i] = unpin_valid_r && (unpin_bank_r == 1'(b)) && (unpin_index_r == INDEX_W'(i));
        filled[b][i] = i_done_valid && (i_beat_bank == 1'(b)) && (i_beat_index == INDEX_W'(i));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < BANK_SLOTS; i++) begin
          state_r[b][i] <= TILE_EMPTY;
          pin_r[b][i]   <= '0;
        end
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < BANK_SLOTS; i++) begin
          pin_r[b][i] <= pin_r[b][i] + PIN_W'(pin_up[b][i]) - PIN_W'(pin_down[b][i]);
          if (retag[b][i]) begin
            state_r[b][i] <= TILE_PENDING;
          end else if (filled[b][i]) begin
            state_r[b][i] <= TILE_VALID;
          end else if (alloc_hit[b][i]) begin
            state_r[b][i] <= TILE_EMPTY;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < BANK_SLOTS; i++) begin
        if (retag[b][i]) begin
          tag_r[b][i]    <= t2_tag_r;
          poison_r[b][i] <= 1'b0;
        end else if (filled[b][i]) begin
          poison_r[b][i] <= i_done_poison;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // handles
  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !o_table_full);
  a_release_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid && o_release_ready |-> (i_release_handle == oldest_r) && (live_r != '0));
  a_walk_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_take |-> !walked_r[walk_ptr_r] &&
                  (LIVE_W'(HANDLE_IDX_W'(walk_ptr_r - oldest_r)) < live_r));

  // walker
  a_match_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t2_valid_r |-> $onehot0(match_r));
  a_hit_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    t2_valid_r && t2_hit |-> state_r[t2_bank][t2_index] != TILE_EMPTY);
  a_hit_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    t2_valid_r && t2_hit |-> tag_r[t2_bank][t2_index] == t2_tag_r);
  a_fill_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && !i_fill_ready |=> t2_valid_r);

  // refills
  a_beat_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid |-> state_r[i_beat_bank][i_beat_index] == TILE_PENDING);
  a_done_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> i_beat_valid);

  for (genvar b = 0; b < BANKS; b++) begin : g_check
    for (genvar i = 0; i < BANK_SLOTS; i++) begin : g_slot
      a_retag_unpinned :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        retag[b][i] |-> (pin_r[b][i] == '0) && (state_r[b][i] != TILE_PENDING));
      a_pin_max :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pin_up[b][i] && !pin_down[b][i] |-> pin_r[b][i] < PIN_W'(HANDLES));
      a_pin_min :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pin_down[b][i] |-> pin_r[b][i] != '0);
      a_pinned_present :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pin_r[b][i] != '0) |-> state_r[b][i] != TILE_EMPTY);
      a_alloc_idle :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        alloc_hit[b][i] |-> (pin_r[b][i] == '0) && (state_r[b][i] != TILE_PENDING));
      a_state_known :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b][i] inside {TILE_EMPTY, TILE_PENDING, TILE_VALID});
    end
  end

  // Tags are unique within a bank. The pairwise check is kept to small
  // configurations, where it serves the proof.
  if (BANK_SLOTS <= 8) begin : g_unique
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar i = 0; i < BANK_SLOTS; i++) begin : g_first
        for (genvar j = i + 1; j < BANK_SLOTS; j++) begin : g_second
          a_unique_tag :
          assert property (@(posedge i_clk) disable iff (!i_rst_n)
            (state_r[b][i] != TILE_EMPTY) && (state_r[b][j] != TILE_EMPTY) |->
              tag_r[b][i] != tag_r[b][j]);
        end
      end
    end
  end

  // a frame slot is reallocated only while no walk is on it
  a_alloc_no_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_alloc_valid |-> !(walk_active_r && (walk_slot_r == i_slot_alloc)) &&
                           !(t1_valid_r && (t1_tag_r.slot == i_slot_alloc)) &&
                           !(t2_valid_r && (t2_tag_r.slot == i_slot_alloc)));
  a_alloc_no_walk_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_alloc_valid |-> !(walk_take && (i_walk_slot == i_slot_alloc)));

  // window shape
  a_walk_strips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_valid |-> i_walk_window.last_strip < WIN_STRIP_W'(WIN_STRIPS));
`endif

endmodule
