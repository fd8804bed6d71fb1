// =============================================================================
// vtnr_seq_check.sv : commit check of the live set
// =============================================================================

module vtnr_seq_check
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // live set, sampled in the start cycle
    input logic i_start,
    input cfg_t i_cfg,

    // result, held until the next start
    output logic  o_done,
    output logic  o_pass,
    output cfg_t  o_cfg,
    output geom_t o_geom
);

  // ===========================================================================
  // Parameters and signals
  // ===========================================================================

  localparam int unsigned NUM_PAIRS = NUM_SLOTS * (NUM_SLOTS - 1) / 2;
  localparam int unsigned STAGES = 5;
  localparam int unsigned END_W = PAGE_W + 1;
  localparam int unsigned MAX_HISTORY = NUM_REFS + 1;
  localparam int unsigned MAX_WEIGHT = 256;
  localparam int unsigned MAX_STRENGTH = SP_WEIGHT_ONE;

  // stage valid bits: sample, geometry, slot ends, overlaps, result
  logic  [   STAGES-1:0]            stage_r;

  cfg_t                             cfg_r;
  geom_t                            geom_r;
  logic                             fields_ok_r;
  logic                             fields_ok_nxt;
  logic  [NUM_SLOTS-1:0][END_W-1:0] slot_end_r;
  logic  [NUM_SLOTS-1:0]            in_range_r;
  logic  [NUM_PAIRS-1:0]            overlap_r;
  logic                             pass_r;

  // ===========================================================================
  // Stage valid chain
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_start};
    end
  end

  // ===========================================================================
  // Sample and field ranges
  // ===========================================================================

  always_comb begin
    fields_ok_nxt = (cfg_r.width >= DIM_W'(MIN_SIZE)) && (cfg_r.width <= DIM_W'(MAX_WIDTH))
      && (cfg_r.height >= DIM_W'(MIN_SIZE)) && (cfg_r.height <= DIM_W'(MAX_HEIGHT))
      && (cfg_r.search_range >= RANGE_W'(MIN_RANGE))
      && (cfg_r.search_range <= RANGE_W'(MAX_RANGE))
      && (cfg_r.hist_depth != 3'd0) && (cfg_r.hist_depth <= 3'(MAX_HISTORY))
      && (cfg_r.angles != '0) && (cfg_r.angles <= ANGLES_W'(MAX_ANGLES))
      && (cfg_r.weight <= 9'(MAX_WEIGHT)) && (cfg_r.sp_strength <= 9'(MAX_STRENGTH));
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cfg_r <= i_cfg;
    end
    if (stage_r[0]) begin
      geom_r      <= geom_of(cfg_r);
      fields_ok_r <= fields_ok_nxt;
    end
  end

  // ===========================================================================
  // Slot ends
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_end_r[s] <= END_W'(cfg_r.slot_base[s]) + END_W'(geom_r.slot_pages);
      end
    end
  end

  // ===========================================================================
  // Pairwise overlap
  // ===========================================================================

  // A slot may end exactly at the top of the address space.
  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        in_range_r[s] <= !slot_end_r[s][PAGE_W] || (slot_end_r[s][PAGE_W-1:0] == '0);
      end
    end
  end

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_first
    for (genvar j = i + 1; j < NUM_SLOTS; j++) begin : g_second
      localparam int unsigned PAIR = i * (2 * NUM_SLOTS - i - 1) / 2 + j - i - 1;

      always_ff @(posedge i_clk) begin
        if (stage_r[2]) begin
          overlap_r[PAIR] <= (END_W'(cfg_r.slot_base[i]) < slot_end_r[j])
            && (END_W'(cfg_r.slot_base[j]) < slot_end_r[i]);
        end
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (stage_r[3]) begin
      pass_r <= fields_ok_r && (&in_range_r) && !(|overlap_r);
    end
  end

  assign o_done = stage_r[STAGES-1];
  assign o_pass = pass_r;
  assign o_cfg  = cfg_r;
  assign o_geom = geom_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> stage_r == '0);
  a_live_geometry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_pass |-> o_geom == geom_of(
      o_cfg
  ));
`endif

endmodule
