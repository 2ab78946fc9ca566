// Snapshot source replaying a stimulus file, and the PPS driver.
module fg_tb_snap
  import fg_pkg::*;
#(
  parameter int unsigned N = 10
) (
  input  logic            clk_i,
  output logic            tvalid_o,
  output logic [N*32-1:0] tdata_o,
  output logic [     1:0] tuser_o,
  output logic            pps_o
);

  longint unsigned cycle;
  int unsigned beats_driven;  // beats handed to the port since the start
  int unsigned beats_started;  // beats the replay has put on the port
  longint unsigned beat_cycle[int unsigned];  // clock in which each beat was sampled
  int pps_offset[int unsigned];  // PPS pulse at this many clocks after a beat
  bit playing;
  logic from_file;  // the beat on the port comes from a stimulus file
  bit abort;
  int unsigned stops;  // replays stopped for a reset
  int unsigned errors;

  initial begin
    cycle        = 0;
    beats_driven = 0;
    beats_started = 0;
    playing      = 1'b0;
    from_file    = 1'b0;
    abort        = 1'b0;
    stops        = 0;
    errors       = 0;
    tvalid_o     = 1'b0;
    tdata_o      = '0;
    tuser_o      = '0;
    pps_o        = 1'b0;
  end

  // BEAT MONITOR
  initial
    forever begin
      @(posedge clk_i);
      if (tvalid_o && from_file) begin
        beat_cycle[beats_driven] = cycle;
        beats_driven++;
      end
      cycle++;
    end

  // PPS
  // A pulse scheduled by a replay is dropped once a reset stops the replay,
  // so that it cannot fire after a reset shorter than its offset.
  task automatic pulse_after(input int unsigned delay);
    int unsigned stops_before;
    stops_before = stops;
    repeat (delay) @(posedge clk_i);
    if (stops != stops_before) return;
    pps_o <= 1'b1;
    @(posedge clk_i);
    pps_o <= 1'b0;
  endtask

  function automatic void schedule_pps(input int unsigned beat, input int offset);
    pps_offset[beat] = offset;
  endfunction

  // REPLAY
  // Each line is: clocks since the previous beat (decimal, at least 1), tuser and
  // tdata (hex).
  task automatic play(input string path);
    int                     handle;
    int                     gap;
    logic        [     1:0] user;
    logic        [N*32-1:0] data;
    int unsigned            beat;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("TB_ERROR snapshot source: cannot open %s", path);
      errors++;
      return;
    end
    playing = 1'b1;
    abort   = 1'b0;
    while (!abort) begin
      if ($fscanf(handle, "%d %h %h", gap, user, data) != 3) break;
      if (gap < 1) gap = 1;
      while (gap > 1 && !abort) begin
        tvalid_o <= 1'b0;
        @(posedge clk_i);
        gap--;
      end
      if (abort) break;
      // The replay keeps its own count, because the monitor counts the previous
      // beat on the same edge when two beats come in consecutive clocks.
      beat = beats_started;
      beats_started++;
      tvalid_o  <= 1'b1;
      tdata_o   <= data;
      tuser_o   <= user;
      from_file <= 1'b1;
      if (pps_offset.exists(beat)) begin
        if (pps_offset[beat] == 0) pps_o <= 1'b1;
        else
          fork
            pulse_after(pps_offset[beat]);
          join_none
      end
      @(posedge clk_i);
      if (pps_offset.exists(beat) && pps_offset[beat] == 0) pps_o <= 1'b0;
    end
    tvalid_o <= 1'b0;
    tuser_o  <= '0;
    $fclose(handle);
    playing = 1'b0;
  endtask

  // Stop the replay and its pulses, ahead of a reset in mid-traffic.
  function automatic void stop();
    abort = 1'b1;
    stops++;
  endfunction

  // Number beats from zero again, after a reset in mid-traffic.
  function automatic void restart();
    beats_driven = 0;
    beats_started = 0;
    beat_cycle.delete();
    pps_offset.delete();
  endfunction

  // Drive random values on the port, for the clocks of a reset.
  task automatic scramble(input int unsigned clocks);
    for (int unsigned i = 0; i < clocks; i++) begin
      from_file <= 1'b0;
      tvalid_o  <= 1'($urandom);
      for (int unsigned word = 0; word < N; word++) tdata_o[32*word+:32] <= $urandom;
      tuser_o <= 2'($urandom);
      pps_o   <= 1'($urandom);
      @(posedge clk_i);
    end
    tvalid_o <= 1'b0;
    pps_o    <= 1'b0;
  endtask

endmodule
