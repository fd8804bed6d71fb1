// =============================================================================
// vtnr_tb_pkg.sv : classes of the top-level testbench
// =============================================================================

package vtnr_tb_pkg;

  import vtnr_model_pkg::*;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_STATE = 12'h014;
  localparam logic [11:0] REG_READ_ERR = 12'h018;
  localparam logic [11:0] REG_WRITE_ERR = 12'h01C;
  localparam logic [11:0] REG_SIZE = 12'h020;
  localparam logic [11:0] REG_FORMAT = 12'h024;
  localparam logic [11:0] REG_FILTER = 12'h028;
  localparam logic [11:0] REG_BLEND = 12'h02C;
  localparam logic [11:0] REG_SPATIAL = 12'h030;
  localparam logic [11:0] REG_SPATIAL_EDGE = 12'h034;
  localparam logic [11:0] REG_SLOT_BASE = 12'h040;
  localparam logic [11:0] REG_STATS = 12'h400;

  localparam logic [31:0] ID_VALUE = 32'h5654_4E52;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0100;

  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_COMMIT = 32'h2;
  localparam logic [31:0] CTRL_FLUSH = 32'h4;

  localparam int EV_FRAME_DONE = 0;
  localparam int EV_SCENE_CUT = 1;
  localparam int EV_LENGTH_ERR = 2;
  localparam int EV_READ_ERR = 3;
  localparam int EV_WRITE_ERR = 4;
  localparam int EV_CONFIG_ERR = 5;
  localparam int EV_STATS_READY = 6;

  localparam int NUM_SLOTS = 6;

  typedef struct packed {
    logic [15:0] data;
    logic        user;
    logic        last;
  } beat_t;

  typedef enum int {
    SHAPE_NORMAL,
    SHAPE_SHORT_LINE,
    SHAPE_LONG_LINE,
    SHAPE_NO_TLAST,
    SHAPE_EARLY_TUSER,
    SHAPE_EARLY_TUSER_MIDLINE,
    SHAPE_EXTRA_LINES,
    SHAPE_MID_START
  } shape_e;

  typedef enum int {
    SCENE_RANDOM,
    SCENE_SMOOTH,
    SCENE_STATIC,
    SCENE_SPECKLE
  } scene_e;

  `include "vtnr_tb_log.svh"
  `include "vtnr_tb_cfg.svh"
  `include "vtnr_scene.svh"
  `include "vtnr_motion_scene.svh"
  `include "vtnr_pattern_scene.svh"
  `include "vtnr_apb_driver.svh"
  `include "vtnr_stream_source.svh"
  `include "vtnr_perf_monitor.svh"
  `include "vtnr_scoreboard.svh"
  `include "vtnr_stream_sink.svh"
  `include "vtnr_input_monitor.svh"
  `include "vtnr_coverage.svh"

endpackage
