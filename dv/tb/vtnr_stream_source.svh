// =============================================================================
// vtnr_stream_source.svh : AXI4-Stream video source
// =============================================================================

class vtnr_stream_source;

  typedef logic [2:0] steer_t;

  virtual vtnr_axis_if vif;
  beat_t               beats      [$];
  steer_t              steers     [$];  // steering index of each queued beat's frame
  int unsigned         gap_percent     = 0;
  bit                  paused          = 1'b0;
  longint unsigned     beats_sent      = 0;

  function new(virtual vtnr_axis_if vif);
    this.vif = vif;
  endfunction

  // The steering index is driven on TUSER beats only, and 0 elsewhere.
  function void push(beat_queue_t frame, steer_t steer = '0);
    foreach (frame[i]) begin
      beats.push_back(frame[i]);
      steers.push_back(steer);
    end
  endfunction

  function bit presenting();
    return vif.tvalid === 1'b1;
  endfunction

  function bit busy();
    return beats.size() > 0 || presenting();
  endfunction

  function int unsigned queued();
    return beats.size();
  endfunction

  // Drops everything, used with a reset of the block.
  function void abort();
    beats.delete();
    steers.delete();
    vif.tvalid <= 1'b0;
    vif.tuser  <= 1'b0;
    vif.steer  <= '0;
    vif.tlast  <= 1'b0;
  endfunction

  function void drive(beat_t beat, steer_t steer);
    vif.tvalid <= 1'b1;
    vif.tdata  <= beat.data;
    vif.tuser  <= beat.user;
    vif.steer  <= beat.user ? steer : '0;
    vif.tlast  <= beat.last;
  endfunction

  task run();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tuser  <= 1'b0;
    vif.steer  <= '0;
    vif.tlast  <= 1'b0;
    forever begin
      @(posedge vif.clk);

      // beat taken at this edge
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1 && vif.rst_n === 1'b1) begin
        if (beats.size() > 0) begin
          void'(beats.pop_front());
          void'(steers.pop_front());
        end
        beats_sent++;
        vif.tvalid <= 1'b0;
      end else if (vif.tvalid === 1'b1) begin
        // a presented beat stays until it is taken
        continue;
      end

      if (beats.size() > 0 && !paused && $urandom_range(0, 99) >= gap_percent) drive(beats[0], steers[0]);
      else vif.tvalid <= 1'b0;
    end
  endtask

endclass
