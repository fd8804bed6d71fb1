// =============================================================================
// vtnr_cache_slots_props.sv : pin and tag properties of the tile slots
// =============================================================================

module vtnr_cache_slots_props
  import vtnr_pkg::*;
  import vtnr_cache_pkg::*;
#(
    parameter  int unsigned TILES        = 8,
    parameter  int unsigned HANDLES      = 4,
    localparam int unsigned PORTS        = 2,
    localparam int unsigned BANK_SLOTS   = TILES / CACHE_BANKS,
    localparam int unsigned INDEX_W      = $clog2(BANK_SLOTS),
    localparam int unsigned HANDLE_IDX_W = $clog2(HANDLES)
) (
    input logic                                                  i_clk,
    input logic                                                  i_rst_n,
    input logic                                                  i_take,
    input logic                                                  i_walk_valid,
    input logic        [                        CTX_W-1:0]       i_walk_ctx,
    input logic        [                       SLOT_W-1:0]       i_walk_slot,
    input window_t                                               i_walk_window,
    input logic                                                  i_fill_ready,
    input logic                                                  i_beat_valid,
    input logic                                                  i_beat_bank,
    input logic        [                      INDEX_W-1:0]       i_beat_index,
    input logic                                                  i_done_valid,
    input logic                                                  i_done_poison,
    input logic                                                  i_release_valid,
    input logic                                                  i_slot_alloc_valid,
    input logic        [                       SLOT_W-1:0]       i_slot_alloc,
    input logic        [PORTS-1:0][         HANDLE_IDX_W-1:0]    i_look_handle,
    input logic        [PORTS-1:0][          CACHE_BANKS-1:0][INDEX_W-1:0] i_tile_index
);

  localparam int unsigned BANKS = CACHE_BANKS;
  localparam int unsigned PIN_W = $clog2(HANDLES + 1);
  localparam int unsigned COUNT_W = $clog2(HANDLES + 1);

  logic                                                         o_table_full;
  logic        [HANDLE_IDX_W-1:0]                               o_next_handle;
  logic                                                         o_walk_ready;
  logic                                                         o_fill_valid;
  logic        [       CTX_W-1:0]                               o_fill_ctx;
  tile_tag_t                                                    o_fill_tag;
  logic                                                         o_fill_bank;
  logic        [     INDEX_W-1:0]                               o_fill_index;
  logic                                                         o_release_ready;
  logic        [       PORTS-1:0]                               o_look_walked;
  window_t     [       PORTS-1:0]                               o_look_window;
  logic        [       PORTS-1:0][WIN_ROWS-1:0][WIN_STRIPS-1:0][INDEX_W-1:0] o_look_index;
  tile_state_e [       PORTS-1:0][   BANKS-1:0]                 o_tile_state;
  logic        [       PORTS-1:0][   BANKS-1:0]                 o_tile_poison;
  logic        [HANDLE_IDX_W-1:0]                               release_handle_r;

  vtnr_cache_slots #(
      .TILES  (TILES),
      .HANDLES(HANDLES),
      .PORTS  (PORTS)
  ) u_slots (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_table_full      (o_table_full),
      .o_next_handle     (o_next_handle),
      .i_take            (i_take),
      .i_walk_valid      (i_walk_valid),
      .o_walk_ready      (o_walk_ready),
      .i_walk_ctx        (i_walk_ctx),
      .i_walk_slot       (i_walk_slot),
      .i_walk_window     (i_walk_window),
      .o_fill_valid      (o_fill_valid),
      .i_fill_ready      (i_fill_ready),
      .o_fill_ctx        (o_fill_ctx),
      .o_fill_tag        (o_fill_tag),
      .o_fill_bank       (o_fill_bank),
      .o_fill_index      (o_fill_index),
      .i_beat_valid      (i_beat_valid),
      .i_beat_bank       (i_beat_bank),
      .i_beat_index      (i_beat_index),
      .i_done_valid      (i_done_valid),
      .i_done_poison     (i_done_poison),
      .i_release_valid   (i_release_valid),
      .o_release_ready   (o_release_ready),
      .i_release_handle  (release_handle_r),
      .i_slot_alloc_valid(i_slot_alloc_valid),
      .i_slot_alloc      (i_slot_alloc),
      .i_look_handle     (i_look_handle),
      .o_look_walked     (o_look_walked),
      .o_look_window     (o_look_window),
      .o_look_index      (o_look_index),
      .i_tile_index      (i_tile_index),
      .o_tile_state      (o_tile_state),
      .o_tile_poison     (o_tile_poison)
  );

  // ===========================================================================
  // Handle order at the ports
  // ===========================================================================

  // Handles are taken, walked and released in ring order, so one counter each
  // names the next handle. The released handle is always the oldest one.
  logic [HANDLE_IDX_W-1:0] walk_next_r;
  logic [     COUNT_W-1:0] unwalked_r;
  logic [     COUNT_W-1:0] unreleased_r;
  logic                    walk_accept;
  logic                    release_accept;

  assign walk_accept    = i_walk_valid && o_walk_ready;
  assign release_accept = i_release_valid && o_release_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_handle_r <= '0;
      walk_next_r      <= '0;
      unwalked_r       <= '0;
      unreleased_r     <= '0;
    end else begin
      if (release_accept) begin
        release_handle_r <= release_handle_r + 1'b1;
      end
      if (walk_accept) begin
        walk_next_r <= walk_next_r + 1'b1;
      end
      unwalked_r   <= unwalked_r + COUNT_W'(i_take) - COUNT_W'(walk_accept);
      unreleased_r <= unreleased_r + COUNT_W'(i_take) - COUNT_W'(release_accept);
    end
  end

  // ===========================================================================
  // Table entries that name a slot
  // ===========================================================================

  // An entry names a slot from the walker's decision until the release
  // unpins it. The bank and index are recorded apart from the table.
  logic [HANDLES-1:0][WIN_ROWS-1:0][WIN_STRIPS-1:0]              named_r;
  logic [HANDLES-1:0][WIN_ROWS-1:0][WIN_STRIPS-1:0]              named_bank_r;
  logic [HANDLES-1:0][WIN_ROWS-1:0][WIN_STRIPS-1:0][INDEX_W-1:0] named_index_r;
  logic                                                          walk_done;
  logic                                                          unpin_now;

  assign walk_done = u_slots.t2_done;
  assign unpin_now = u_slots.release_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      named_r <= '0;
    end else begin
      if (walk_done) begin
        named_r[u_slots.t2_handle_r][u_slots.t2_row_r][u_slots.t2_strip_r] <= 1'b1;
      end
      if (unpin_now) begin
        named_r[u_slots.release_handle_r][u_slots.release_row_r][u_slots.release_strip_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_done) begin
      named_bank_r[u_slots.t2_handle_r][u_slots.t2_row_r][u_slots.t2_strip_r]  <= u_slots.t2_bank;
      named_index_r[u_slots.t2_handle_r][u_slots.t2_row_r][u_slots.t2_strip_r] <= u_slots.t2_index;
    end
  end

  // Pins are counted by handle. A handle names a slot from one entry at most,
  // which f_pin_once checks, so this is also the count of named entries.
  localparam int unsigned ENTRIES = WIN_ROWS * WIN_STRIPS;

  logic      [BANKS-1:0][BANK_SLOTS-1:0][HANDLES-1:0] named_by;
  logic      [BANKS-1:0][BANK_SLOTS-1:0][  PIN_W:0]   named_count;
  logic      [BANKS-1:0][BANK_SLOTS-1:0]              pin_match;
  logic      [HANDLES-1:0]                            named_once;
  logic      [BANKS-1:0][BANK_SLOTS-1:0]              tag_kept;
  tile_tag_t [BANKS-1:0][BANK_SLOTS-1:0]              last_tag_r;
  logic      [BANKS-1:0][BANK_SLOTS-1:0]              last_pinned_r;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < BANK_SLOTS; i++) begin
        named_by[b][i] = '0;
        for (int h = 0; h < HANDLES; h++) begin
          for (int r = 0; r < WIN_ROWS; r++) begin
            for (int s = 0; s < WIN_STRIPS; s++) begin
              if (named_r[h][r][s] && named_bank_r[h][r][s] == 1'(b) &&
                  named_index_r[h][r][s] == INDEX_W'(i)) begin
                named_by[b][i][h] = 1'b1;
              end
            end
          end
        end

        // an unpin in flight still counts until it lands
        named_count[b][i] = (PIN_W + 1)'(u_slots.unpin_valid_r && u_slots.unpin_bank_r == 1'(b) &&
                                         u_slots.unpin_index_r == INDEX_W'(i));
        for (int h = 0; h < HANDLES; h++) begin
          named_count[b][i] = named_count[b][i] + (PIN_W + 1)'(named_by[b][i][h]);
        end
        pin_match[b][i] = ((PIN_W + 1)'(u_slots.pin_r[b][i]) == named_count[b][i]);
        tag_kept[b][i]  = !last_pinned_r[b][i] || (u_slots.tag_r[b][i] == last_tag_r[b][i]);
      end
    end
  end

  always_comb begin
    for (int h = 0; h < HANDLES; h++) begin
      named_once[h] = 1'b1;
      for (int p = 0; p < ENTRIES; p++) begin
        for (int q = p + 1; q < ENTRIES; q++) begin
          if (named_r[h][p/WIN_STRIPS][p%WIN_STRIPS] && named_r[h][q/WIN_STRIPS][q%WIN_STRIPS] &&
              named_bank_r[h][p/WIN_STRIPS][p%WIN_STRIPS] ==
              named_bank_r[h][q/WIN_STRIPS][q%WIN_STRIPS] &&
              named_index_r[h][p/WIN_STRIPS][p%WIN_STRIPS] ==
              named_index_r[h][q/WIN_STRIPS][q%WIN_STRIPS]) begin
            named_once[h] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_pinned_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < BANK_SLOTS; i++) begin
          last_pinned_r[b][i] <= (u_slots.pin_r[b][i] != '0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < BANK_SLOTS; i++) begin
        last_tag_r[b][i] <= u_slots.tag_r[b][i];
      end
    end
  end

  // ===========================================================================
  // Input contracts
  // ===========================================================================

  logic take_legal;
  logic walk_legal;
  logic release_legal;
  logic window_legal;
  logic refill_legal;
  logic alloc_legal;

  assign take_legal    = !i_take || !o_table_full;
  assign walk_legal    = !walk_accept || (unwalked_r != '0);
  assign release_legal = !release_accept || (unreleased_r != '0);
  assign window_legal  = 32'(i_walk_window.last_strip) < WIN_STRIPS;
  assign refill_legal  = (!i_beat_valid ||
                          u_slots.state_r[i_beat_bank][i_beat_index] == TILE_PENDING) &&
                         (!i_done_valid || i_beat_valid);

  // A frame slot is rewritten only when none of its tiles is pinned or
  // pending and no window on it is being walked.
  always_comb begin
    alloc_legal = !i_slot_alloc_valid || !(
        (u_slots.walk_active_r && u_slots.walk_slot_r == i_slot_alloc) ||
        (walk_accept && i_walk_slot == i_slot_alloc) ||
        (u_slots.t1_valid_r && u_slots.t1_tag_r.slot == i_slot_alloc) ||
        (u_slots.t2_valid_r && u_slots.t2_tag_r.slot == i_slot_alloc));
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < BANK_SLOTS; i++) begin
        if (u_slots.alloc_hit[b][i] &&
            (u_slots.pin_r[b][i] != '0 || u_slots.state_r[b][i] == TILE_PENDING)) begin
          alloc_legal = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Proof form
  // ===========================================================================

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (take_legal);
      assume (walk_legal);
      assume (release_legal);
      assume (window_legal);
      assume (refill_legal);
      assume (alloc_legal);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_pin_count : assert (&pin_match);
      f_pin_once : assert (&named_once);
      f_pinned_tag : assert (&tag_kept);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------

  // Entries are walked and released in raster order, so the named entries of
  // a handle are the window positions between its release point and its
  // walker point.
  localparam int unsigned POS_W = 4;

  function automatic logic [POS_W-1:0] raster(input logic [WIN_ROW_W-1:0] row,
                                              input logic [WIN_STRIP_W-1:0] strip);
    return POS_W'(row) * POS_W'(WIN_STRIPS) + POS_W'(strip);
  endfunction

  logic [HANDLES-1:0][POS_W:0]                        walked_to;
  logic [HANDLES-1:0][POS_W:0]                        released_to;
  logic [HANDLES-1:0]                                 handle_ok;
  logic [  COUNT_W:0]                                 done_walks_r;
  logic [BANKS-1:0]                                   bank_unique;
  logic [15:0]                                        walker_ok;
  logic                                               t2_ok;
  logic [        1:0]                                 trailing;
  logic [HANDLES-1:0][SLOT_W-1:0]                     frame_slot_r;
  logic [HANDLES-1:0]                                 tags_ok;

  logic [HANDLES-1:0]                                 used_r;

  // frame slot of each walked window
  always_ff @(posedge i_clk) begin
    if (walk_accept) begin
      frame_slot_r[walk_next_r] <= i_walk_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else if (walk_accept) begin
      used_r[walk_next_r] <= 1'b1;
    end
  end

  // raster position of the window entry after the given one
  function automatic logic [3:0] next_entry(input logic [HANDLE_IDX_W-1:0] handle,
                                            input logic [WIN_ROW_W-1:0] row,
                                            input logic [WIN_STRIP_W-1:0] strip);
    if (strip == u_slots.window_r[handle].last_strip) begin
      return 4'(row) * 4'(WIN_STRIPS) + 4'(WIN_STRIPS);
    end
    return 4'(row) * 4'(WIN_STRIPS) + 4'(strip) + 4'(1);
  endfunction

  function automatic tile_tag_t tile_of(input logic [SLOT_W-1:0] slot, input window_t window,
                                        input int row, input int strip);
    tile_tag_t tag;
    tag.slot  = slot;
    tag.strip = window.first_strip + STRIP_W'(strip);
    tag.row   = window.first_row + TILE_ROW_W'(row);
    return tag;
  endfunction

  // last entries of finished walks still in the walker stages
  assign trailing = 2'(u_slots.t1_valid_r && u_slots.t1_last_r) +
                    2'(u_slots.t2_valid_r && u_slots.t2_last_r);

  // walks finished and not yet released
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_walks_r <= '0;
    end else begin
      done_walks_r <= done_walks_r + (COUNT_W + 1)'(u_slots.t2_done && u_slots.t2_last_r) -
          (COUNT_W + 1)'(u_slots.release_done);
    end
  end

  always_comb begin
    for (int h = 0; h < HANDLES; h++) begin
      if (u_slots.t2_valid_r && u_slots.t2_handle_r == HANDLE_IDX_W'(h)) begin
        walked_to[h] = (POS_W + 1)'(raster(u_slots.t2_row_r, u_slots.t2_strip_r));
      end else if (u_slots.t1_valid_r && u_slots.t1_handle_r == HANDLE_IDX_W'(h)) begin
        walked_to[h] = (POS_W + 1)'(raster(u_slots.t1_row_r, u_slots.t1_strip_r));
      end else if (u_slots.walk_active_r && u_slots.walk_handle_r == HANDLE_IDX_W'(h)) begin
        walked_to[h] = (POS_W + 1)'(raster(u_slots.walk_row_r, u_slots.walk_strip_r));
      end else if (u_slots.walked_r[h]) begin
        walked_to[h] = (POS_W + 1)'(WIN_ROWS * WIN_STRIPS);
      end else begin
        walked_to[h] = '0;
      end
      if (u_slots.release_busy_r && u_slots.release_handle_r == HANDLE_IDX_W'(h)) begin
        released_to[h] = (POS_W + 1)'(raster(u_slots.release_row_r, u_slots.release_strip_r));
      end else begin
        released_to[h] = '0;
      end
      handle_ok[h] = 1'b1;
      for (int r = 0; r < WIN_ROWS; r++) begin
        for (int s = 0; s < WIN_STRIPS; s++) begin
          logic in_window;
          logic named;
          in_window = (r <= 32'(u_slots.window_r[h].last_row)) &&
              (s <= 32'(u_slots.window_r[h].last_strip)) &&
              ((POS_W + 1)'(raster(WIN_ROW_W'(r), WIN_STRIP_W'(s))) >= released_to[h]) &&
              ((POS_W + 1)'(raster(WIN_ROW_W'(r), WIN_STRIP_W'(s))) < walked_to[h]);
          named = named_r[h][r][s];
          if (named != in_window) begin
            handle_ok[h] = 1'b0;
          end
          if (named && (u_slots.index_r[h][r][s] != named_index_r[h][r][s] ||
                        (u_slots.window_r[h].first_strip[0] ^ 1'(s)) != named_bank_r[h][r][s])) begin
            handle_ok[h] = 1'b0;
          end
        end
      end
    end

    // a named slot holds the tile of its entry
    for (int h = 0; h < HANDLES; h++) begin
      tags_ok[h] = 1'b1;
      for (int r = 0; r < WIN_ROWS; r++) begin
        for (int s = 0; s < WIN_STRIPS; s++) begin
          if (named_r[h][r][s] &&
              (u_slots.tag_r[named_bank_r[h][r][s]][named_index_r[h][r][s]] !=
               tile_of(frame_slot_r[h], u_slots.window_r[h], r, s) ||
               u_slots.state_r[named_bank_r[h][r][s]][named_index_r[h][r][s]] == TILE_EMPTY)) begin
            tags_ok[h] = 1'b0;
          end
        end
      end
    end

    // tags of the slots in use differ within a bank
    for (int b = 0; b < BANKS; b++) begin
      bank_unique[b] = 1'b1;
      for (int i = 0; i < BANK_SLOTS; i++) begin
        for (int j = i + 1; j < BANK_SLOTS; j++) begin
          if (u_slots.state_r[b][i] != TILE_EMPTY && u_slots.state_r[b][j] != TILE_EMPTY &&
              u_slots.tag_r[b][i] == u_slots.tag_r[b][j]) begin
            bank_unique[b] = 1'b0;
          end
        end
      end
    end

    // walker stages follow the window of their handle
    walker_ok = '1;
    if (u_slots.walk_active_r) begin
      walker_ok[0] = u_slots.walk_window_r == u_slots.window_r[u_slots.walk_handle_r] &&
          u_slots.walk_handle_r == u_slots.walk_ptr_r &&
          32'(u_slots.walk_strip_r) <= 32'(u_slots.walk_window_r.last_strip) &&
          u_slots.walk_row_r <= u_slots.walk_window_r.last_row &&
          !u_slots.walked_r[u_slots.walk_handle_r];
    end
    if (u_slots.t1_valid_r) begin
      walker_ok[1] = u_slots.t1_tag_r.strip[0] ==
          (u_slots.window_r[u_slots.t1_handle_r].first_strip[0] ^ u_slots.t1_strip_r[0]) &&
          u_slots.t1_last_r == (u_slots.t1_row_r == u_slots.window_r[u_slots.t1_handle_r].last_row &&
                                u_slots.t1_strip_r == u_slots.window_r[u_slots.t1_handle_r].last_strip) &&
          32'(u_slots.t1_strip_r) <= 32'(u_slots.window_r[u_slots.t1_handle_r].last_strip) &&
          u_slots.t1_row_r <= u_slots.window_r[u_slots.t1_handle_r].last_row &&
          !u_slots.walked_r[u_slots.t1_handle_r] &&
          (!u_slots.walk_active_r || u_slots.walk_handle_r == u_slots.t1_handle_r ||
           u_slots.walk_handle_r == u_slots.t1_handle_r + 1'b1);
    end
    if (u_slots.t2_valid_r) begin
      walker_ok[2] = u_slots.t2_tag_r.strip[0] ==
          (u_slots.window_r[u_slots.t2_handle_r].first_strip[0] ^ u_slots.t2_strip_r[0]) &&
          u_slots.t2_last_r == (u_slots.t2_row_r == u_slots.window_r[u_slots.t2_handle_r].last_row &&
                                u_slots.t2_strip_r == u_slots.window_r[u_slots.t2_handle_r].last_strip) &&
          32'(u_slots.t2_strip_r) <= 32'(u_slots.window_r[u_slots.t2_handle_r].last_strip) &&
          u_slots.t2_row_r <= u_slots.window_r[u_slots.t2_handle_r].last_row &&
          !u_slots.walked_r[u_slots.t2_handle_r];
    end
    if (u_slots.t1_valid_r && u_slots.t2_valid_r && u_slots.t1_handle_r == u_slots.t2_handle_r) begin
      walker_ok[3] = raster(u_slots.t2_row_r, u_slots.t2_strip_r) <
          raster(u_slots.t1_row_r, u_slots.t1_strip_r) && !u_slots.t2_last_r;
    end
    if (u_slots.t1_valid_r && u_slots.walk_active_r &&
        u_slots.t1_handle_r == u_slots.walk_handle_r) begin
      walker_ok[4] = raster(u_slots.t1_row_r, u_slots.t1_strip_r) <
          raster(u_slots.walk_row_r, u_slots.walk_strip_r) && !u_slots.t1_last_r;
    end
    if (u_slots.t2_valid_r && u_slots.walk_active_r &&
        u_slots.t2_handle_r == u_slots.walk_handle_r) begin
      walker_ok[5] = raster(u_slots.t2_row_r, u_slots.t2_strip_r) <
          raster(u_slots.walk_row_r, u_slots.walk_strip_r) && !u_slots.t2_last_r;
    end
    if (u_slots.t2_valid_r && u_slots.walk_active_r && !u_slots.t1_valid_r &&
        u_slots.t2_handle_r != u_slots.walk_handle_r) begin
      walker_ok[6] = u_slots.t2_last_r;
    end
    if (u_slots.t1_valid_r && u_slots.t2_valid_r && u_slots.t1_handle_r != u_slots.t2_handle_r) begin
      walker_ok[7] = u_slots.t2_last_r && u_slots.t1_handle_r == u_slots.t2_handle_r + 1'b1;
    end
    if (u_slots.t1_valid_r && u_slots.walk_active_r &&
        u_slots.t1_handle_r != u_slots.walk_handle_r) begin
      walker_ok[8] = u_slots.t1_last_r;
    end

    // the newest finished walk sits right behind the walk pointer
    if (u_slots.t1_valid_r && u_slots.t1_last_r) begin
      walker_ok[9] = walker_ok[9] && u_slots.walk_ptr_r == u_slots.t1_handle_r + 1'b1;
    end else if (u_slots.t2_valid_r && u_slots.t2_last_r) begin
      walker_ok[10] = walker_ok[10] && u_slots.walk_ptr_r == u_slots.t2_handle_r + 1'b1;
    end

    // walker stages hold consecutive entries of the window
    if (u_slots.t1_valid_r && u_slots.t2_valid_r) begin
      walker_ok[12] = (u_slots.t1_handle_r == u_slots.t2_handle_r) ?
          (raster(u_slots.t1_row_r, u_slots.t1_strip_r) == next_entry(
              u_slots.t2_handle_r, u_slots.t2_row_r, u_slots.t2_strip_r)) :
          (u_slots.t1_row_r == '0 && u_slots.t1_strip_r == '0);
    end
    if (u_slots.walk_active_r && u_slots.t1_valid_r) begin
      walker_ok[13] = (u_slots.t1_handle_r == u_slots.walk_handle_r) ?
          (raster(u_slots.walk_row_r, u_slots.walk_strip_r) == next_entry(
              u_slots.t1_handle_r, u_slots.t1_row_r, u_slots.t1_strip_r)) :
          (u_slots.walk_row_r == '0 && u_slots.walk_strip_r == '0);
    end
    if (u_slots.walk_active_r && !u_slots.t1_valid_r && u_slots.t2_valid_r) begin
      walker_ok[14] = (u_slots.t2_handle_r == u_slots.walk_handle_r) ?
          (raster(u_slots.walk_row_r, u_slots.walk_strip_r) == next_entry(
              u_slots.t2_handle_r, u_slots.t2_row_r, u_slots.t2_strip_r)) :
          (u_slots.walk_row_r == '0 && u_slots.walk_strip_r == '0);
    end
    if (u_slots.walk_active_r && !u_slots.t1_valid_r && !u_slots.t2_valid_r) begin
      walker_ok[15] = named_r[u_slots.walk_handle_r] == '0 ||
          (u_slots.walk_row_r != '0 || u_slots.walk_strip_r != '0);
    end

    // walker tags are the tiles of their entries
    if (u_slots.walk_active_r) begin
      walker_ok[11] = u_slots.walk_slot_r == frame_slot_r[u_slots.walk_handle_r];
    end
    if (u_slots.t1_valid_r) begin
      walker_ok[1] = walker_ok[1] && u_slots.t1_tag_r == tile_of(
          frame_slot_r[u_slots.t1_handle_r], u_slots.window_r[u_slots.t1_handle_r],
          32'(u_slots.t1_row_r), 32'(u_slots.t1_strip_r));
    end
    if (u_slots.t2_valid_r) begin
      walker_ok[2] = walker_ok[2] && u_slots.t2_tag_r == tile_of(
          frame_slot_r[u_slots.t2_handle_r], u_slots.window_r[u_slots.t2_handle_r],
          32'(u_slots.t2_row_r), 32'(u_slots.t2_strip_r));
    end

    // a walk in progress keeps its stages fed
    if (u_slots.t1_valid_r && !u_slots.t1_last_r) begin
      walker_ok[9] = u_slots.walk_active_r && u_slots.walk_handle_r == u_slots.t1_handle_r;
    end
    if (u_slots.t2_valid_r && !u_slots.t2_last_r) begin
      walker_ok[10] = (u_slots.t1_valid_r && u_slots.t1_handle_r == u_slots.t2_handle_r) ||
          (!u_slots.t1_valid_r && u_slots.walk_active_r &&
           u_slots.walk_handle_r == u_slots.t2_handle_r);
    end

    // the decide stage matches at most one slot, which is in use and holds its tag
    t2_ok = 1'b1;
    if (u_slots.t2_valid_r) begin
      t2_ok = (u_slots.match_r & (u_slots.match_r - 1'b1)) == '0;
      for (int i = 0; i < BANK_SLOTS; i++) begin
        if (u_slots.match_r[i] && (u_slots.tag_r[u_slots.t2_bank][i] != u_slots.t2_tag_r ||
                                   u_slots.state_r[u_slots.t2_bank][i] == TILE_EMPTY)) begin
          t2_ok = 1'b0;
        end
        if (!u_slots.match_r[i] && u_slots.state_r[u_slots.t2_bank][i] != TILE_EMPTY &&
            u_slots.tag_r[u_slots.t2_bank][i] == u_slots.t2_tag_r) begin
          t2_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_named : assert (&handle_ok);
      h_tags : assert (&tags_ok);
      h_unique : assert (&bank_unique);
      h_walker : assert (&walker_ok);
      h_decide : assert (t2_ok);
      h_live : assert (u_slots.live_r == unreleased_r + COUNT_W'(u_slots.release_busy_r));
      h_live_bound : assert (32'(u_slots.live_r) <= HANDLES);
      h_release_wait :
      assert (!u_slots.release_busy_r || u_slots.walked_r[u_slots.release_handle_r] ||
              (u_slots.release_row_r == '0 && u_slots.release_strip_r == '0));
      h_release_inside :
      assert (!u_slots.release_busy_r || (
          u_slots.release_strip_r <= u_slots.window_r[u_slots.release_handle_r].last_strip &&
          u_slots.release_row_r <= u_slots.window_r[u_slots.release_handle_r].last_row));
      h_oldest :
      assert (!u_slots.release_busy_r || u_slots.release_handle_r == u_slots.oldest_r);
      h_release_next :
      assert (release_handle_r == u_slots.oldest_r + HANDLE_IDX_W'(u_slots.release_busy_r));
      h_alloc : assert (u_slots.alloc_ptr_r == u_slots.oldest_r + HANDLE_IDX_W'(u_slots.live_r));
      h_walks :
      assert (u_slots.walk_ptr_r == u_slots.oldest_r + HANDLE_IDX_W'(done_walks_r) +
                                    HANDLE_IDX_W'(trailing) &&
              walk_next_r == u_slots.walk_ptr_r + HANDLE_IDX_W'(u_slots.walk_active_r) &&
              32'(done_walks_r) + 32'(trailing) + 32'(u_slots.walk_active_r) + 32'(unwalked_r) ==
              32'(u_slots.live_r));
      h_unpin :
      assert (!u_slots.unpin_valid_r || (32'(u_slots.pin_r[u_slots.unpin_bank_r][u_slots.unpin_index_r]) >= 1));
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_banks
    for (genvar i = 0; i < BANK_SLOTS; i++) begin : g_slots
      always_comb begin
        if (i_rst_n) begin
          h_state_known : assert (u_slots.state_r[b][i] inside {TILE_EMPTY, TILE_PENDING, TILE_VALID});
          h_pinned_present :
          assert (u_slots.pin_r[b][i] == '0 || u_slots.state_r[b][i] != TILE_EMPTY);
        end
      end
    end
  end

  for (genvar h = 0; h < HANDLES; h++) begin : g_handles
    always_comb begin
      if (i_rst_n) begin
        h_window_width : assert (!used_r[h] || 32'(u_slots.window_r[h].last_strip) < WIN_STRIPS);
        h_unused :
        assert (used_r[h] || (named_r[h] == '0 && !u_slots.walked_r[h] &&
                              !(u_slots.walk_active_r && u_slots.walk_handle_r == HANDLE_IDX_W'(h)) &&
                              !(u_slots.t1_valid_r && u_slots.t1_handle_r == HANDLE_IDX_W'(h)) &&
                              !(u_slots.t2_valid_r && u_slots.t2_handle_r == HANDLE_IDX_W'(h))));
        h_walked_flag :
        assert (u_slots.walked_r[h] == (32'(HANDLE_IDX_W'(h - u_slots.oldest_r)) <
                                        32'(done_walks_r)));
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_shared_slot : cover (u_slots.pin_r[0][1] == PIN_W'(2));
      c_release : cover (u_slots.release_done);
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned shared_pins = 0;
  int unsigned releases = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < BANK_SLOTS; i++) begin
          if (u_slots.pin_up[b][i] && u_slots.pin_r[b][i] != '0) begin
            shared_pins <= shared_pins + 1;
          end
        end
      end
      if (u_slots.release_done) begin
        releases <= releases + 1;
      end
    end
  end

  m_take_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_legal)
  else fail("testbench took a handle from a full table");

  m_walk_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_legal)
  else fail("testbench walked a handle that was not taken");

  m_release_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_legal)
  else fail("testbench released a handle that was not taken");

  m_window_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_legal)
  else fail("testbench sent a window wider than three strips");

  m_alloc_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_legal)
  else fail("testbench rewrote a frame slot with pinned or pending tiles");

  m_refill_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill_legal)
  else fail("testbench filled a slot that is not pending");

  a_pin_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &pin_match)
  else fail($sformatf("pin counts differ from the naming handles (%b)", pin_match));

  a_pin_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &named_once)
  else fail($sformatf("a handle names a slot from two entries (%b)", named_once));

  a_pinned_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &tag_kept)
  else fail($sformatf("a pinned slot was retagged (%b)", tag_kept));

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR cache slots time %0t: %s", $time, what);
    end
  endfunction
`endif

endmodule
