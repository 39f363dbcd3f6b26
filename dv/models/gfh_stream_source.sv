// Frame source on a 64-bit stream

module gfh_stream_source
  import gfh_pkg::*;
  import gfh_tb_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  u64_t                        cycle_i,
    input  time_t                       time_i,
    output logic  [     LINE_WIDTH-1:0] tdata_o,
    output logic  [LINE_KEEP_WIDTH-1:0] tkeep_o,
    output logic                        tvalid_o,
    output logic                        tlast_o,
    output logic                        tuser_o,
    input  logic                        tready_i
);

  // Frames to send in order, and frames started, for the testbench to collect
  gfh_frame frames[$];
  gfh_frame started[$];

  // Duty cycle of valid within a frame, in bursts
  int unsigned duty_percent = 67;
  int unsigned mean_burst = 6;
  bit ready_seen;
  bit drop_next_frame;
  int unsigned frames_sent = 0;
  int unsigned beats_sent = 0;
  int unsigned protocol_errors = 0;

  gfh_random rng = new(SEED);
  gfh_frame current;
  int beat;
  int idle_left;
  int run_left;
  bit run_on;

  // Insert a frame in time order behind frames due no later
  function automatic void schedule(gfh_frame frame);
    int index = frames.size();
    while (index > 0 && frames[index-1].not_before > frame.not_before) index--;
    frames.insert(index, frame);
  endfunction

  function automatic void flush();
    frames.delete();
  endfunction

  function automatic bit idle();
    return frames.size() == 0 && current == null;
  endfunction

  function automatic bit burst_on();
    if (duty_percent >= 100) return 1'b1;
    if (run_left == 0) begin
      run_on = !run_on;
      if (run_on) run_left = rng.range(1, 2 * mean_burst - 1);
      else run_left = rng.range(0, 2 * mean_burst * (100 - duty_percent) / duty_percent);
      if (run_left == 0) begin
        run_on   = 1'b1;
        run_left = rng.range(1, 2 * mean_burst - 1);
      end
    end
    run_left--;
    return run_on;
  endfunction

  // Present the next beat of the current frame
  function automatic void load_beat();
    logic [LINE_WIDTH-1:0] data = '0;
    logic [LINE_KEEP_WIDTH-1:0] keep = '0;
    for (int i = 0; i < LINE_KEEP_WIDTH; i++)
    if (beat * LINE_KEEP_WIDTH + i < current.bytes.size()) begin
      data[8*i+:8] = current.bytes[beat*LINE_KEEP_WIDTH+i];
      keep[i] = 1'b1;
    end
    tdata_o  <= data;
    tkeep_o  <= keep;
    tlast_o  <= beat == current.beats() - 1;
    tuser_o  <= beat == current.beats() - 1 && current.fcs_error;
    tvalid_o <= 1'b1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_o <= 1'b0;
      tdata_o  <= '0;
      tkeep_o  <= '0;
      tlast_o  <= 1'b0;
      tuser_o  <= 1'b0;
      if (current != null) begin
        current.cut_by_reset = 1'b1;
        current = null;
      end
      idle_left = 0;
      run_left = 0;
      run_on = 1'b0;
      ready_seen = 1'b0;
      drop_next_frame = 1'b1;
    end else begin
      if (ready_seen && !tready_i) begin
        protocol_errors++;
        $display("%m: ERROR tready fell after reset at cycle %0d", cycle_i);
      end
      if (tready_i) ready_seen = 1'b1;

      // Record a taken beat
      if (tvalid_o && tready_i) begin
        if (beat == 0) begin
          current.first_cycle  = cycle_i;
          current.ingress_time = time_i;

          // The receiver discards the first frame that ends after reset
          if (drop_next_frame) begin
            current.dropped = 1'b1;
            current.note = {current.note, " first after reset"};
            drop_next_frame = 1'b0;
          end
          started.push_back(current);
        end
        current.beat_cycles.push_back(cycle_i);
        beats_sent++;
        beat++;
        if (beat == current.beats()) begin
          current.last_cycle = cycle_i;
          current.sent = 1'b1;
          frames_sent++;
          current   = null;
          idle_left = IDLE_CYCLES_BETWEEN_FRAMES;
        end
      end

      // Offer the next beat unless one is waiting
      if (!(tvalid_o && !tready_i)) begin
        tvalid_o <= 1'b0;
        if (idle_left > 0) idle_left--;
        else begin
          if (current == null && frames.size() != 0 && frames[0].not_before <= cycle_i) begin
            current = frames.pop_front();
            beat = 0;
            current.beat_cycles.delete();
          end
          if (current != null && (beat == 0 || burst_on())) load_beat();
        end
      end
    end
  end

endmodule
