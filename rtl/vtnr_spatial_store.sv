// =============================================================================
// vtnr_spatial_store.sv : line store of the four previous lines
// =============================================================================

module vtnr_spatial_store
  import vtnr_pkg::*;
  import vtnr_spatial_pkg::*;
#(
    parameter  int unsigned MAX_W       = MAX_WIDTH,
    localparam int unsigned WORDS       = MAX_W / SP_WORD_PIXELS,
    localparam int unsigned WORD_ADDR_W = $clog2(WORDS)
) (
    input logic i_clk,

    // pixels of the line being written, one lane a line
    input logic                   i_wr_valid,
    input logic [  SP_LANE_W-1:0] i_wr_lane,
    input logic [WORD_ADDR_W-1:0] i_wr_word,
    input logic [ SP_INDEX_W-1:0] i_wr_index,
    input logic                   i_wr_flush,
    input logic [    PIXEL_W-1:0] i_wr_data,

    // word reads, the same word of every lane
    input logic                   i_rd_en,
    input logic [WORD_ADDR_W-1:0] i_rd_word,

    // one column of the word read last, rotated so entry 0 is the oldest line
    input  logic    [     SP_LANE_W-1:0] i_rot,
    input  logic    [    SP_INDEX_W-1:0] i_index,
    output sample_t [SP_STORE_LINES-1:0] o_column
);

  // ===========================================================================
  // Signals
  // ===========================================================================

  sample_t [SP_WORD_PIXELS-2:0]                     gather_r;
  sample_t [SP_WORD_PIXELS-1:0]                     wr_word;
  sample_t [SP_STORE_LINES-1:0][SP_WORD_PIXELS-1:0] rd_words;
  sample_t [SP_STORE_LINES-1:0]                     lane_samples;

  // ===========================================================================
  // Word assembly
  // ===========================================================================

  // Columns past the line's last pixel carry stale samples. They are never
  // selected, because the window repeats the edge column there.
  always_ff @(posedge i_clk) begin
    if (i_wr_valid && !i_wr_flush) begin
      gather_r[i_wr_index] <= i_wr_data;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < SP_WORD_PIXELS - 1; i++) begin
      wr_word[i] = gather_r[i];
    end
    wr_word[SP_WORD_PIXELS-1] = i_wr_data;
    wr_word[i_wr_index]       = i_wr_data;
  end

  // ===========================================================================
  // Lane arrays
  // ===========================================================================

  for (genvar lane = 0; lane < SP_STORE_LINES; lane++) begin : g_lane
    logic wr_en;

    assign wr_en = i_wr_flush && (i_wr_lane == SP_LANE_W'(lane));

    vtnr_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(SP_STORE_WORD_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(i_wr_word),
        .i_wr_data(wr_word),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_word),
        .o_rd_data(rd_words[lane])
    );

    assign lane_samples[lane] = rd_words[lane][i_index];
  end

  // ===========================================================================
  // Column out
  // ===========================================================================

  always_comb begin
    for (int unsigned k = 0; k < SP_STORE_LINES; k++) begin
      o_column[k] = lane_samples[SP_LANE_W'(i_rot+SP_LANE_W'(k))];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_flush_valid :
  assert property (@(posedge i_clk) i_wr_flush |-> i_wr_valid);
  a_word_in_store :
  assert property (@(posedge i_clk) i_wr_flush |-> 32'(i_wr_word) < WORDS);
`endif

endmodule
