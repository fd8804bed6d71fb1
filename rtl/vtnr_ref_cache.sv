// =============================================================================
// vtnr_ref_cache.sv : tile cache of one reference frame
// =============================================================================

module vtnr_ref_cache
  import vtnr_pkg::*;
#(
    parameter int unsigned REF = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    // posts and reads, estimator on 0 and warp on 1
    input  logic        [1:0] i_post_valid,
    output logic        [1:0] o_post_ready,
    input  cache_post_t [1:0] i_post,
    input  logic        [1:0] i_req_valid,
    output logic        [1:0] o_req_ready,
    input  cache_req_t  [1:0] i_req,
    output logic        [1:0] o_rsp_valid,
    output cache_rsp_t  [1:0] o_rsp,

    // DMA read requester
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output dma_rd_req_t              o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [WORD_W-1:0] i_rd_data,
    input  logic                     i_rd_last,
    input  logic                     i_rd_err
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned PORTS = 2;
  localparam int unsigned BANKS = 2;
  localparam int unsigned SIDES = 2;
  localparam int unsigned ROW_SET_W = 2;
  localparam int unsigned PAIR_SET_W = 3;
  localparam int unsigned SET_W = $clog2(SIDES) + ROW_SET_W + PAIR_SET_W;
  localparam int unsigned SETS = 2 ** SET_W;
  localparam int unsigned TILE_ROW_W = $clog2(MAX_HEIGHT / TILE_LINES);
  localparam int unsigned RAM_DEPTH = SETS * TILE_LINES;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned INFLIGHT = 16;
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned LINE_IDX_W = STRIP_W + DIM_W;

  typedef struct packed {
    logic                  valid;
    logic                  pending;
    logic                  poison;
    logic [SLOT_W-1:0]     slot;
    logic [STRIP_W-1:0]    strip;
    logic [TILE_ROW_W-1:0] row;
  } tag_t;

  typedef struct packed {
    logic             bank;
    logic [SET_W-1:0] set;
  } fill_t;

  // Each port fills its own half of the sets, so that an estimator running
  // far ahead of the warp cannot evict the tiles of the warp window and the
  // reverse. A half holds 4 tile rows by 8 strip pairs (256 pixels by 32
  // lines over both banks).
  function automatic logic [SET_W-1:0] set_of(input logic side,
                                              input logic [PAIR_SET_W-1:0] strip_pair,
                                              input logic [ROW_SET_W-1:0] row_low);
    return {side, row_low, strip_pair};
  endfunction

  // ===========================================================================
  // Read ports
  // ===========================================================================

  logic [PORTS-1:0]                              look_valid;
  logic [PORTS-1:0][     CTX_W-1:0]              look_ctx;
  logic [PORTS-1:0][    SLOT_W-1:0]              look_slot;
  logic [PORTS-1:0][TILE_ROW_W-1:0]              look_row;
  logic [PORTS-1:0][      BY_W-1:0]              look_block_row;
  logic [PORTS-1:0][     BANKS-1:0][STRIP_W-1:0] look_strip;
  logic [PORTS-1:0][     BANKS-1:0]              look_need;
  logic [PORTS-1:0][           2:0]              look_line;
  logic [PORTS-1:0]                              grant;
  logic [PORTS-1:0][     BANKS-1:0]              tile_poison;
  logic [BANKS-1:0][    WORD_W-1:0]              bank_rdata;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    vtnr_cache_port #(
        .REF(REF)
    ) u_port (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_ctx_table     (i_ctx_table),
        .i_slot_commit   (i_slot_commit),
        .i_req_valid     (i_req_valid[p]),
        .o_req_ready     (o_req_ready[p]),
        .i_req           (i_req[p]),
        .o_look_valid    (look_valid[p]),
        .o_look_ctx      (look_ctx[p]),
        .o_look_slot     (look_slot[p]),
        .o_look_tile_row (look_row[p]),
        .o_look_block_row(look_block_row[p]),
        .o_look_strip    (look_strip[p]),
        .o_look_need     (look_need[p]),
        .o_look_line     (look_line[p]),
        .i_grant         (grant[p]),
        .i_tile_poison   (tile_poison[p]),
        .i_bank_rdata    (bank_rdata),
        .o_rsp_valid     (o_rsp_valid[p]),
        .o_rsp           (o_rsp[p])
    );
  end

  // ===========================================================================
  // Tag lookup
  // ===========================================================================

  tag_t [BANKS-1:0][ SETS-1:0]            tag_r;
  logic [PORTS-1:0][BANKS-1:0][SET_W-1:0] own_set;
  logic [PORTS-1:0][BANKS-1:0][SET_W-1:0] other_set;
  logic [PORTS-1:0][BANKS-1:0]            use_other;
  logic [PORTS-1:0][BANKS-1:0][SET_W-1:0] look_set;
  tag_t [PORTS-1:0][BANKS-1:0]            look_tag;
  logic [PORTS-1:0][BANKS-1:0]            look_match;
  logic [PORTS-1:0][BANKS-1:0]            look_hit;
  logic [PORTS-1:0][BANKS-1:0]            look_miss;
  logic [PORTS-1:0]                       all_hit;

  /* verilator lint_off UNUSEDSIGNAL */
  // the poison flag plays no part in a match
  function automatic logic tag_holds(input tag_t tag, input logic [SLOT_W-1:0] slot,
                                     input logic [STRIP_W-1:0] strip,
                                     input logic [TILE_ROW_W-1:0] row);
    return (tag.valid || tag.pending) && (tag.slot == slot) && (tag.strip == strip) &&
           (tag.row == row);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A read is served from the half of the other port when only that half
  // holds the tile. Misses are always refilled into the half of the port.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int b = 0; b < BANKS; b++) begin
        own_set[p][b] = set_of(
            1'(p), look_strip[p][b][PAIR_SET_W:1], look_row[p][ROW_SET_W-1:0]
        );
        other_set[p][b] = set_of(
            !1'(p), look_strip[p][b][PAIR_SET_W:1], look_row[p][ROW_SET_W-1:0]
        );
        use_other[p][b] = !tag_holds(
            tag_r[b][own_set[p][b]], look_slot[p], look_strip[p][b], look_row[p]
        ) && tag_holds(
            tag_r[b][other_set[p][b]], look_slot[p], look_strip[p][b], look_row[p]
        );
        look_set[p][b] = use_other[p][b] ? other_set[p][b] : own_set[p][b];
        look_tag[p][b] = tag_r[b][look_set[p][b]];
        look_match[p][b] = (look_tag[p][b].slot == look_slot[p]) &&
                           (look_tag[p][b].strip == look_strip[p][b]) &&
                           (look_tag[p][b].row == look_row[p]);
        look_hit[p][b] = look_tag[p][b].valid && look_match[p][b];
        look_miss[p][b]  = look_need[p][b] && !look_hit[p][b] &&
                           !(look_tag[p][b].pending && look_match[p][b]);
        tile_poison[p][b] = look_tag[p][b].poison;
      end
      all_hit[p] = look_valid[p] && (look_hit[p][0] || !look_need[p][0]) &&
                   (look_hit[p][1] || !look_need[p][1]);
    end
  end

  // ===========================================================================
  // Refill beats
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // room is reserved through fill_count before a refill is issued
  logic                           fill_room;
  logic                           req_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           fill_valid;
  logic                           fill_pop;
  fill_t                          fill_head;
  logic  [$clog2(INFLIGHT+1)-1:0] fill_count;
  fill_t                          fill_new;
  logic                           issue;
  logic  [                   2:0] beat_r;
  logic                           beat_err_r;
  logic                           fill_done;

  vtnr_fifo #(
      .WIDTH($bits(fill_t)),
      .DEPTH(INFLIGHT)
  ) u_fill_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(fill_room),
      .i_data (fill_new),
      .o_valid(fill_valid),
      .i_ready(fill_pop),
      .o_data (fill_head),
      .o_count(fill_count)
  );

  assign fill_done = i_rd_valid && (beat_r == 3'(TILE_LINES - 1));
  assign fill_pop  = fill_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r     <= '0;
      beat_err_r <= 1'b0;
    end else if (i_rd_valid) begin
      beat_r     <= beat_r + 1'b1;
      beat_err_r <= fill_done ? 1'b0 : (beat_err_r || i_rd_err);
    end
  end

  // ===========================================================================
  // Bank access
  // ===========================================================================

  logic [PORTS-1:0] read_ok;
  logic             rr_last_r;
  logic             read_port;
  logic             read_any;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      read_ok[p] = all_hit[p] && !(i_rd_valid && look_need[p][fill_head.bank]);
    end
    read_port = read_ok[1] && (!read_ok[0] || !rr_last_r);
    read_any  = read_ok[0] || read_ok[1];
    grant     = '0;
    if (read_any) begin
      grant[read_port] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_last_r <= 1'b0;
    end else if (read_any) begin
      rr_last_r <= read_port;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic                  bank_en;
    logic                  bank_we;
    logic [RAM_ADDR_W-1:0] bank_addr;

    assign bank_we = i_rd_valid && (fill_head.bank == 1'(b));
    assign bank_en = bank_we || (read_any && look_need[read_port][b]);
    assign bank_addr = bank_we ? {fill_head.set, beat_r}
                               : {look_set[read_port][b], look_line[read_port]};

    vtnr_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_en),
        .i_we   (bank_we),
        .i_addr (bank_addr),
        .i_wdata(i_rd_data),
        .o_rdata(bank_rdata[b])
    );
  end

  // ===========================================================================
  // Demand ownership
  // ===========================================================================

  // One waiting read at a time owns the refill path. Its tiles are protected
  // until it is answered, which breaks the cycle of two reads that each hold
  // a tile the other must evict.
  logic             owner_valid_r;
  logic             owner_r;
  logic [PORTS-1:0] waiting;

  assign waiting = look_valid & ~all_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_valid_r <= 1'b0;
      owner_r       <= 1'b0;
    end else if (owner_valid_r) begin
      if (grant[owner_r]) begin
        owner_valid_r <= 1'b0;
      end
    end else if (waiting != '0) begin
      owner_valid_r <= 1'b1;
      owner_r       <= (waiting == 2'b11) ? !owner_r : waiting[1];
    end
  end

  // ===========================================================================
  // Refill selection
  // ===========================================================================

  logic                  post_valid;
  logic                  post_source;
  logic [     CTX_W-1:0] post_ctx;
  logic [    SLOT_W-1:0] post_slot;
  logic [   STRIP_W-1:0] post_strip;
  logic [TILE_ROW_W-1:0] post_row;
  logic [      BY_W-1:0] post_block_row;
  logic                  post_done;

  vtnr_cache_post #(
      .REF(REF)
  ) u_post (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx_table     (i_ctx_table),
      .i_post_valid    (i_post_valid),
      .o_post_ready    (o_post_ready),
      .i_post          (i_post),
      .o_tile_valid    (post_valid),
      .o_tile_source   (post_source),
      .o_tile_ctx      (post_ctx),
      .o_tile_slot     (post_slot),
      .o_tile_strip    (post_strip),
      .o_tile_row      (post_row),
      .o_tile_block_row(post_block_row),
      .i_tile_done     (post_done)
  );


  logic                           path_room;
  logic                           demand_valid;
  logic                           demand_bank;
  logic                           demand_ready;
  logic                           demand_issue;
  logic                           post_bank;
  logic [              SET_W-1:0] post_set;
  logic [              SET_W-1:0] post_other_set;
  logic                           post_present;
  logic                           post_protected;
  logic                           post_skip;
  logic                           post_issue;
  logic [                    1:0] path_count;
  logic [$clog2(REQ_DEPTH+1)-1:0] req_count;
  logic                           addr_valid_r;
  logic                           line_valid_r;

  assign path_count = 2'(addr_valid_r) + 2'(line_valid_r) + 2'(req_count);
  assign path_room  = (path_count < 2'd2) && (32'(fill_count) < INFLIGHT);

  // demand tile of the owner
  always_comb begin
    demand_bank = !look_miss[owner_r][0];
    demand_valid = owner_valid_r && (look_miss[owner_r] != '0);
    demand_ready = !look_tag[owner_r][demand_bank].pending &&
                   (slot_commit_of(i_slot_commit, look_slot[owner_r]).pix_rows >
                    look_block_row[owner_r]);
    demand_issue = demand_valid && demand_ready && path_room;
  end

  // posted tile
  always_comb begin
    post_bank = post_strip[0];
    post_set = set_of(post_source, post_strip[PAIR_SET_W:1], post_row[ROW_SET_W-1:0]);
    post_other_set = set_of(!post_source, post_strip[PAIR_SET_W:1], post_row[ROW_SET_W-1:0]);
    post_present = tag_holds(tag_r[post_bank][post_set], post_slot, post_strip, post_row) ||
                   tag_holds(tag_r[post_bank][post_other_set], post_slot, post_strip, post_row);
    post_protected = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (look_valid[p] && look_need[p][post_bank] && (look_set[p][post_bank] == post_set)) begin
        post_protected = 1'b1;
      end
    end
    post_skip  = post_present || tag_r[post_bank][post_set].pending || post_protected ||
                 (slot_commit_of(i_slot_commit, post_slot).pix_rows <= post_block_row);
    post_issue = post_valid && !post_skip && !demand_issue && path_room;
    post_done = post_valid && (post_skip || post_issue);
  end

  // chosen refill
  logic                  new_side;
  logic [     CTX_W-1:0] new_ctx;
  logic [    SLOT_W-1:0] new_slot;
  logic [   STRIP_W-1:0] new_strip;
  logic [TILE_ROW_W-1:0] new_row;

  assign issue         = demand_issue || post_issue;
  assign new_side      = demand_issue ? owner_r : post_source;
  assign new_ctx       = demand_issue ? look_ctx[owner_r] : post_ctx;
  assign new_slot      = demand_issue ? look_slot[owner_r] : post_slot;
  assign new_strip     = demand_issue ? look_strip[owner_r][demand_bank] : post_strip;
  assign new_row       = demand_issue ? look_row[owner_r] : post_row;
  assign fill_new.bank = new_strip[0];
  assign fill_new.set  = set_of(new_side, new_strip[PAIR_SET_W:1], new_row[ROW_SET_W-1:0]);

  // ===========================================================================
  // Tag update
  // ===========================================================================

  logic [NUM_SLOTS-1:0][BY_W-1:0] rows_seen_r;
  logic [NUM_SLOTS-1:0]           slot_restart;

  // A slot's pixel counter falls only when a new frame is allocated to it,
  // and its tiles are then stale.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_restart[s] = i_slot_commit[s].pix_rows < rows_seen_r[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_seen_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        rows_seen_r[s] <= i_slot_commit[s].pix_rows;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < SETS; s++) begin
          if (slot_flag_of(slot_restart, tag_r[b][s].slot)) begin
            tag_r[b][s].valid <= 1'b0;
          end
        end
      end
      if (issue) begin
        tag_r[fill_new.bank][fill_new.set] <= '{
            valid: 1'b0,
            pending: 1'b1,
            poison: 1'b0,
            slot: new_slot,
            strip: new_strip,
            row: new_row
        };
      end
      if (fill_done) begin
        tag_r[fill_head.bank][fill_head.set].valid   <= 1'b1;
        tag_r[fill_head.bank][fill_head.set].pending <= 1'b0;
        tag_r[fill_head.bank][fill_head.set].poison  <= beat_err_r || i_rd_err;
      end
    end
  end

  // ===========================================================================
  // Burst address
  // ===========================================================================

  logic        [     CTX_W-1:0] addr_ctx_r;
  logic        [    SLOT_W-1:0] addr_slot_r;
  logic        [   STRIP_W-1:0] addr_strip_r;
  logic        [TILE_ROW_W-1:0] addr_row_r;
  logic        [     CTX_W-1:0] line_ctx_r;
  logic        [    SLOT_W-1:0] line_slot_r;
  logic        [   FRAME_W-1:0] line_frame_r;
  logic        [LINE_IDX_W-1:0] line_index_r;
  logic        [    PAGE_W-1:0] line_base_r;
  dma_rd_req_t                  req_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_valid_r <= 1'b0;
      line_valid_r <= 1'b0;
    end else begin
      addr_valid_r <= issue;
      line_valid_r <= addr_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      addr_ctx_r   <= new_ctx;
      addr_slot_r  <= new_slot;
      addr_strip_r <= new_strip;
      addr_row_r   <= new_row;
    end
    if (addr_valid_r) begin
      line_ctx_r <= addr_ctx_r;
      line_slot_r <= addr_slot_r;
      line_frame_r <= i_ctx_table[addr_ctx_r].frame;
      line_index_r <= LINE_IDX_W'(addr_strip_r) * LINE_IDX_W'(i_ctx_table[addr_ctx_r].geom.height_pad) +
                      LINE_IDX_W'({addr_row_r, 3'b000});
      line_base_r <= slot_base_of(i_ctx_table[addr_ctx_r].cfg, addr_slot_r);
    end
  end

  assign req_new.addr  = {line_base_r, PAGE_BITS'(0)} + ADDR_W'({line_index_r, 5'b00000});
  assign req_new.beats = REQ_BEATS_W'(TILE_LINES);
  assign req_new.ctx   = line_ctx_r;
  assign req_new.slot  = line_slot_r;
  assign req_new.frame = line_frame_r;

  vtnr_fifo #(
      .WIDTH($bits(dma_rd_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(line_valid_r),
      .o_ready(req_room),
      .i_data (req_new),
      .o_valid(o_rd_req_valid),
      .i_ready(i_rd_req_ready),
      .o_data (o_rd_req),
      .o_count(req_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_evict_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> !tag_r[fill_new.bank][fill_new.set].pending);
  a_no_evict_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    post_issue && owner_valid_r && look_need[owner_r][fill_new.bank] |->
      (look_set[owner_r][fill_new.bank] != fill_new.set));
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> fill_valid);
  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> (i_rd_last == fill_done));
  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_done |-> tag_r[fill_head.bank][fill_head.set].pending);
  a_fill_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_done && issue |-> (fill_head != fill_new));
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_valid_r |-> (32'(req_count) < REQ_DEPTH));
  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_restart_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_restart != '0) |-> !(issue && slot_restart[new_slot]));
  for (genvar b = 0; b < BANKS; b++) begin : g_tag_check
    for (genvar s = 0; s < SETS; s++) begin : g_set
      a_tag_state :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(tag_r[b][s].valid && tag_r[b][s].pending));
      a_restart_pending :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_restart[tag_r[b][s].slot] |-> !tag_r[b][s].pending);
    end
  end
`endif

endmodule
