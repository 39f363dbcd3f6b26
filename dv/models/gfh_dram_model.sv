// DRAM slave model

module gfh_dram_model
  import gfh_pkg::*;
#(
    parameter int unsigned READ_LATENCY = 120,
    parameter int unsigned WRITE_LATENCY = 40,
    parameter int unsigned LATENCY_JITTER = 8,
    parameter int unsigned READY_PERCENT = 80,
    parameter int unsigned RVALID_PERCENT = 100,
    parameter bit READ_INTERLEAVE = 1'b0,
    parameter int unsigned SEED = 1,
    parameter bit STOP_ON_ERROR = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  DRAM_ID_WIDTH-1:0] dram_awid_i,
    input  logic [DRAM_ADDR_WIDTH-1:0] dram_awaddr_i,
    input  logic [                7:0] dram_awlen_i,
    input  logic [                2:0] dram_awsize_i,
    input  logic [                1:0] dram_awburst_i,
    input  logic                       dram_awvalid_i,
    output logic                       dram_awready_o,

    input  logic [DRAM_DATA_WIDTH-1:0] dram_wdata_i,
    input  logic [DRAM_STRB_WIDTH-1:0] dram_wstrb_i,
    input  logic                       dram_wlast_i,
    input  logic                       dram_wvalid_i,
    output logic                       dram_wready_o,

    output logic [DRAM_ID_WIDTH-1:0] dram_bid_o,
    output logic [              1:0] dram_bresp_o,
    output logic                     dram_bvalid_o,
    input  logic                     dram_bready_i,

    input  logic [  DRAM_ID_WIDTH-1:0] dram_arid_i,
    input  logic [DRAM_ADDR_WIDTH-1:0] dram_araddr_i,
    input  logic [                7:0] dram_arlen_i,
    input  logic [                2:0] dram_arsize_i,
    input  logic [                1:0] dram_arburst_i,
    input  logic                       dram_arvalid_i,
    output logic                       dram_arready_o,

    output logic [  DRAM_ID_WIDTH-1:0] dram_rid_o,
    output logic [DRAM_DATA_WIDTH-1:0] dram_rdata_o,
    output logic [                1:0] dram_rresp_o,
    output logic                       dram_rlast_o,
    output logic                       dram_rvalid_o,
    input  logic                       dram_rready_i
);

  localparam int unsigned BEAT_BYTES = DRAM_DATA_WIDTH / 8;
  localparam int unsigned MAX_BURST = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [DRAM_ADDR_WIDTH-5:0] line_t;

  typedef struct {
    logic [DRAM_ID_WIDTH-1:0] id;
    line_t                    line;
    int unsigned              beats;
    int unsigned              sent;
    longint unsigned          due;
    logic [1:0]               resp;
  } burst_t;

  typedef struct {
    logic [DRAM_DATA_WIDTH-1:0] data;
    logic [DRAM_STRB_WIDTH-1:0] strb;
    logic                       last;
  } wbeat_t;

  // Storage and queues
  logic [DRAM_DATA_WIDTH-1:0] memory[line_t];
  int unsigned pending_writes[line_t];
  burst_t read_q[$];
  burst_t aw_q[$];
  wbeat_t w_q[$];
  burst_t b_q[$];
  longint unsigned cycle;

  // Run-time controls, settable by hierarchical reference or the functions below
  int unsigned ready_percent = READY_PERCENT;
  int unsigned rvalid_percent = RVALID_PERCENT;
  int unsigned stall_percent = 0;
  int unsigned stall_cycles = 0;
  int unsigned fail_reads = 0;
  int unsigned fail_writes = 0;
  line_t read_error_first = '1;
  line_t read_error_last = '0;
  line_t write_error_first = '1;
  line_t write_error_last = '0;

  // Statistics and findings
  int unsigned errors = 0;
  int unsigned reads_accepted = 0;
  int unsigned writes_accepted = 0;
  int unsigned read_beats = 0;
  int unsigned write_beats = 0;
  int unsigned uninitialized_reads = 0;
  int unsigned read_errors_sent = 0;
  int unsigned write_errors_sent = 0;
  int unsigned max_reads_outstanding = 0;
  int unsigned max_writes_outstanding = 0;
  int unsigned writes_outstanding = 0;

  logic [63:0] random_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(SEED);
  int unsigned stall_left = 0;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[31:0];
  endfunction

  function automatic bit chance(int unsigned percent);
    return (next_random() % 100) < percent;
  endfunction

  function automatic void report(string text);
    errors++;
    if (STOP_ON_ERROR) $error("gfh_dram_model: %s", text);
    else if (errors <= 20) $display("%m: ERROR %s", text);
  endfunction

  // Fault injection
  function automatic void fail_next_reads(int unsigned count);
    fail_reads = count;
  endfunction

  function automatic void fail_next_writes(int unsigned count);
    fail_writes = count;
  endfunction

  function automatic void fail_read_range(logic [DRAM_ADDR_WIDTH-1:0] first,
                                          logic [DRAM_ADDR_WIDTH-1:0] last);
    read_error_first = first[DRAM_ADDR_WIDTH-1:4];
    read_error_last  = last[DRAM_ADDR_WIDTH-1:4];
  endfunction

  function automatic void fail_write_range(logic [DRAM_ADDR_WIDTH-1:0] first,
                                           logic [DRAM_ADDR_WIDTH-1:0] last);
    write_error_first = first[DRAM_ADDR_WIDTH-1:4];
    write_error_last  = last[DRAM_ADDR_WIDTH-1:4];
  endfunction

  function automatic void set_backpressure(int unsigned ready, int unsigned rvalid,
                                           int unsigned stall_chance, int unsigned stall_length);
    ready_percent  = ready;
    rvalid_percent = rvalid;
    stall_percent  = stall_chance;
    stall_cycles   = stall_length;
  endfunction

  // Backdoor access
  function automatic logic [DRAM_DATA_WIDTH-1:0] peek(logic [DRAM_ADDR_WIDTH-1:0] address);
    line_t line;
    line = address[DRAM_ADDR_WIDTH-1:4];
    return memory.exists(line) ? memory[line] : '0;
  endfunction

  function automatic void poke(logic [DRAM_ADDR_WIDTH-1:0] address,
                               logic [DRAM_DATA_WIDTH-1:0] data);
    memory[address[DRAM_ADDR_WIDTH-1:4]] = data;
  endfunction

  function automatic bit overlaps(line_t line, int unsigned beats, line_t first, line_t last);
    return first <= last && line <= last && line + line_t'(beats) - 1 >= first;
  endfunction

  // Check one address phase
  function automatic void check_address(string channel, logic [DRAM_ADDR_WIDTH-1:0] address,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    logic [DRAM_ADDR_WIDTH-1:0] end_address;
    end_address = address + (DRAM_ADDR_WIDTH'(len) + 1) * BEAT_BYTES - 1;
    if (burst != 2'b01) report($sformatf("%s burst type %0d is not INCR", channel, burst));
    if (size != 3'd4) report($sformatf("%s size %0d is not 16 bytes", channel, size));
    if (int'(len) + 1 > MAX_BURST) report($sformatf("%s burst of %0d beats", channel, len + 1));
    if (address[3:0] != 0) report($sformatf("%s address %h not beat aligned", channel, address));
    if (address[DRAM_ADDR_WIDTH-1:12] != end_address[DRAM_ADDR_WIDTH-1:12])
      report($sformatf("%s burst at %h crosses a 4 KiB boundary", channel, address));
  endfunction

  // Pick the burst to serve from a queue of completed work
  function automatic int pick(ref burst_t queue[$], input bit keep_current);
    int eligible[$];
    for (int i = 0; i < queue.size(); i++) begin
      bit older_same_id;
      older_same_id = 1'b0;
      if (queue[i].due > cycle) continue;
      for (int j = 0; j < i; j++) if (queue[j].id == queue[i].id) older_same_id = 1'b1;
      if (older_same_id) continue;
      if (keep_current && queue[i].sent != 0) return i;
      eligible.push_back(i);
    end
    if (eligible.size() == 0) return -1;
    return eligible[next_random()%eligible.size()];
  endfunction

  logic [DRAM_ID_WIDTH-1:0] awid_q, arid_q;
  logic [DRAM_ADDR_WIDTH-1:0] awaddr_q, araddr_q;
  logic [7:0] awlen_q, arlen_q;
  logic [DRAM_DATA_WIDTH-1:0] wdata_q;
  logic [DRAM_STRB_WIDTH-1:0] wstrb_q;
  logic wlast_q;
  logic awwait_q, arwait_q, wwait_q;
  int current_read;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dram_awready_o <= 1'b0;
      dram_wready_o <= 1'b0;
      dram_arready_o <= 1'b0;
      dram_bvalid_o <= 1'b0;
      dram_bid_o <= '0;
      dram_bresp_o <= RESP_OKAY;
      dram_rvalid_o <= 1'b0;
      dram_rid_o <= '0;
      dram_rdata_o <= '0;
      dram_rresp_o <= RESP_OKAY;
      dram_rlast_o <= 1'b0;
      read_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      pending_writes.delete();
      awwait_q <= 1'b0;
      arwait_q <= 1'b0;
      wwait_q  <= 1'b0;
      writes_outstanding = 0;
      current_read = -1;
    end else begin
      cycle++;

      // Check that a waiting master holds its request
      if (awwait_q && !(dram_awvalid_i && dram_awid_i == awid_q && dram_awaddr_i == awaddr_q
                        && dram_awlen_i == awlen_q))
        report("AW request changed or withdrawn before awready");
      if (arwait_q && !(dram_arvalid_i && dram_arid_i == arid_q && dram_araddr_i == araddr_q
                        && dram_arlen_i == arlen_q))
        report("AR request changed or withdrawn before arready");
      if (wwait_q && !(dram_wvalid_i && dram_wdata_i == wdata_q && dram_wstrb_i == wstrb_q
                       && dram_wlast_i == wlast_q))
        report("W beat changed or withdrawn before wready");
      awwait_q <= dram_awvalid_i && !dram_awready_o;
      arwait_q <= dram_arvalid_i && !dram_arready_o;
      wwait_q  <= dram_wvalid_i && !dram_wready_o;
      awid_q   <= dram_awid_i;
      awaddr_q <= dram_awaddr_i;
      awlen_q  <= dram_awlen_i;
      arid_q   <= dram_arid_i;
      araddr_q <= dram_araddr_i;
      arlen_q  <= dram_arlen_i;
      wdata_q  <= dram_wdata_i;
      wstrb_q  <= dram_wstrb_i;
      wlast_q  <= dram_wlast_i;

      // Accept a write address
      if (dram_awvalid_i && dram_awready_o) begin
        burst_t entry;
        check_address("AW", dram_awaddr_i, dram_awlen_i, dram_awsize_i, dram_awburst_i);
        entry.id = dram_awid_i;
        entry.line = dram_awaddr_i[DRAM_ADDR_WIDTH-1:4];
        entry.beats = int'(dram_awlen_i) + 1;
        entry.sent = 0;
        entry.due = 0;
        entry.resp = RESP_OKAY;
        if (fail_writes != 0) begin
          fail_writes--;
          entry.resp = RESP_SLVERR;
        end
        if (overlaps(entry.line, entry.beats, write_error_first, write_error_last))
          entry.resp = RESP_SLVERR;
        for (int i = 0; i < read_q.size(); i++)
        if (overlaps(
                entry.line,
                entry.beats,
                read_q[i].line,
                read_q[i].line + line_t'(read_q[i].beats) - 1
            ))
          report($sformatf("write at %h overlaps a read still in flight", dram_awaddr_i));
        for (int i = 0; i < entry.beats; i++) pending_writes[entry.line+line_t'(i)]++;
        aw_q.push_back(entry);
        writes_accepted++;
        writes_outstanding++;
        if (writes_outstanding > max_writes_outstanding)
          max_writes_outstanding = writes_outstanding;
        if (writes_outstanding > DRAM_WRITES)
          report($sformatf("%0d writes outstanding", writes_outstanding));
      end

      // Accept a write beat
      if (dram_wvalid_i && dram_wready_o) begin
        wbeat_t beat;
        beat.data = dram_wdata_i;
        beat.strb = dram_wstrb_i;
        beat.last = dram_wlast_i;
        w_q.push_back(beat);
        write_beats++;
      end

      // Apply write beats to their bursts
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        wbeat_t beat;
        line_t line;
        logic [DRAM_DATA_WIDTH-1:0] word;
        beat = w_q.pop_front();
        line = aw_q[0].line + line_t'(aw_q[0].sent);
        word = memory.exists(line) ? memory[line] : '0;
        for (int b = 0; b < BEAT_BYTES; b++) if (beat.strb[b]) word[b*8+:8] = beat.data[b*8+:8];
        memory[line] = word;
        aw_q[0].sent++;
        if (beat.last != (aw_q[0].sent == aw_q[0].beats))
          report($sformatf("wlast %0d on beat %0d of %0d", beat.last, aw_q[0].sent, aw_q[0].beats));
        if (aw_q[0].sent == aw_q[0].beats) begin
          burst_t done;
          done = aw_q.pop_front();
          done.due = cycle + 64'(WRITE_LATENCY) + 64'(next_random() % (LATENCY_JITTER + 1));
          done.sent = 0;
          b_q.push_back(done);
        end
      end

      // Accept a read address
      if (dram_arvalid_i && dram_arready_o) begin
        burst_t entry;
        check_address("AR", dram_araddr_i, dram_arlen_i, dram_arsize_i, dram_arburst_i);
        entry.id = dram_arid_i;
        entry.line = dram_araddr_i[DRAM_ADDR_WIDTH-1:4];
        entry.beats = int'(dram_arlen_i) + 1;
        entry.sent = 0;
        entry.due = cycle + 64'(READ_LATENCY) - 1 + 64'(next_random() % (LATENCY_JITTER + 1));
        entry.resp = RESP_OKAY;
        if (fail_reads != 0) begin
          fail_reads--;
          entry.resp = RESP_SLVERR;
        end
        if (overlaps(entry.line, entry.beats, read_error_first, read_error_last))
          entry.resp = RESP_SLVERR;
        for (int i = 0; i < entry.beats; i++)
        if (pending_writes.exists(entry.line + line_t'(i)))
          report($sformatf("read at %h overlaps a write not yet acknowledged", dram_araddr_i));
        read_q.push_back(entry);
        reads_accepted++;
        if (read_q.size() > max_reads_outstanding) max_reads_outstanding = read_q.size();
        if (read_q.size() > DRAM_READS) report($sformatf("%0d reads outstanding", read_q.size()));
      end

      // Retire a write response
      if (dram_bvalid_o && dram_bready_i) begin
        int index;
        index = -1;
        for (int i = 0; i < b_q.size(); i++) if (b_q[i].sent != 0) index = i;
        for (int i = 0; i < b_q[index].beats; i++) begin
          line_t line;
          line = b_q[index].line + line_t'(i);
          if (pending_writes[line] <= 1) pending_writes.delete(line);
          else pending_writes[line]--;
        end
        if (b_q[index].resp != RESP_OKAY) write_errors_sent++;
        b_q.delete(index);
        writes_outstanding--;
        dram_bvalid_o <= 1'b0;
      end

      // Retire a read beat
      if (dram_rvalid_o && dram_rready_i) begin
        read_beats++;
        read_q[current_read].sent++;
        if (read_q[current_read].resp != RESP_OKAY) read_errors_sent++;
        if (read_q[current_read].sent == read_q[current_read].beats) read_q.delete(current_read);
        current_read = -1;
        dram_rvalid_o <= 1'b0;
      end

      // Offer the next write response
      if (!(dram_bvalid_o && !dram_bready_i)) begin
        int index;
        index = pick(b_q, 1'b0);
        if (index >= 0 && chance(ready_percent)) begin
          b_q[index].sent = 1;
          dram_bvalid_o <= 1'b1;
          dram_bid_o <= b_q[index].id;
          dram_bresp_o <= b_q[index].resp;
        end
      end

      // Offer the next read beat
      if (!(dram_rvalid_o && !dram_rready_i)) begin
        int index;
        index = pick(read_q, !READ_INTERLEAVE);
        if (index >= 0 && chance(rvalid_percent)) begin
          line_t line;
          line = read_q[index].line + line_t'(read_q[index].sent);
          if (!memory.exists(line)) uninitialized_reads++;
          current_read = index;
          dram_rvalid_o <= 1'b1;
          dram_rid_o <= read_q[index].id;
          dram_rdata_o <= memory.exists(line) ? memory[line] : '0;
          dram_rresp_o <= read_q[index].resp;
          dram_rlast_o <= read_q[index].sent + 1 == read_q[index].beats;
        end
      end

      // Draw the ready signals, with occasional long stalls
      if (stall_left != 0) begin
        stall_left--;
        dram_awready_o <= 1'b0;
        dram_wready_o  <= 1'b0;
        dram_arready_o <= 1'b0;
      end else begin
        if (stall_percent != 0 && chance(stall_percent)) stall_left = stall_cycles;

        // Refuse far beyond the limits, which are already reported, to keep a runaway master cheap
        dram_awready_o <= chance(ready_percent) && writes_outstanding < 2 * DRAM_WRITES;
        dram_wready_o  <= chance(ready_percent) && w_q.size() < 64 * MAX_BURST;
        dram_arready_o <= chance(ready_percent) && read_q.size() < 2 * DRAM_READS;
      end
    end
  end

endmodule
