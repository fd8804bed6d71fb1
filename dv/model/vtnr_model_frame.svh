// =============================================================================
// vtnr_model_frame.svh : expected results of one frame
// =============================================================================

class vtnr_model_frame;

  // ===========================================================================
  // Frame record
  // ===========================================================================

  int unsigned             frame_num;
  int unsigned             slot;
  vtnr_model_cfg           cfg;
  bit                      malformed;
  bit                      extra_lines;
  bit                      scene_cut;
  bit                      flushed_before;
  int unsigned             num_refs;
  int unsigned             ref_frame       [  4];

  // compounding
  int unsigned             steer;
  bit                      angle_err;
  bit                      angle_out;      // index of K or more, kept out of history
  int unsigned             mean_count      [  6];  // pixels averaged over n candidates
  int unsigned             offsets_below;          // level offsets used, by sign
  int unsigned             offsets_above;

  // ===========================================================================
  // Pixels, raster order
  // ===========================================================================

  shortint unsigned        out_pix         [ ];
  shortint unsigned        blend_pix       [ ];  // before the spatial filter
  shortint unsigned        stored_pix      [ ];
  shortint unsigned        dec             [ ];

  // ===========================================================================
  // Per block, raster block order
  // ===========================================================================

  bit               [ 7:0] field_vx        [  ]  [4];
  bit               [ 7:0] field_vy        [  ]  [4];
  bit               [ 3:0] field_valid     [ ];
  bit               [ 3:0] keep            [ ];
  int unsigned             block_sum       [ ];
  int unsigned             block_dev       [ ];
  bit               [ 3:0] sad_valid       [ ];
  int unsigned             sad             [  ]  [4];
  int                      v1_x            [ ];  // as searched, also where undefined
  int                      v1_y            [ ];
  int                      coarse_x        [ ];
  int                      coarse_y        [ ];
  int                      centre_x        [ ];  // fine-search centre, full pixels
  int                      centre_y        [ ];
  bit                      coarse_lost     [ ];
  bit                      v1_lost         [ ];

  // ===========================================================================
  // Events and memory errors
  // ===========================================================================

  // Bits in events must be set by the frame. Bits in events_optional may be
  // set as well, because they depend on which reads the block issues beyond
  // the warp sources (tiles fetched early, references excluded by a cut).
  bit               [ 6:0] events;
  bit               [ 6:0] events_optional;
  bit               [ 3:0] read_failed;
  int unsigned             read_fail_block [  4];
  bit                      write_failed;
  int unsigned             write_fail_row;

  // statistics bank as read from the STATS window
  bit               [31:0] stats           [256];

  // ===========================================================================
  // Field comparison
  // ===========================================================================

  // Bit k set: the vector to reference index k of block b is defined and may
  // be compared. A vector with its bit clear reads as zero here and is
  // undefined in the block. The flags byte and the zero bytes always compare.
  function bit [3:0] vectors_to_compare(int unsigned b);
    return field_valid[b];
  endfunction

endclass
