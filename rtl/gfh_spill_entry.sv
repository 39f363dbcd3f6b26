// Spill index entry check

module gfh_spill_entry
  import gfh_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input dram_word_t base_i,
    input dram_word_t last_i,
    input dram_word_t size_i,
    input logic       restart_i,

    // Entries as read from the index ring
    input  logic         entry_valid_i,
    output logic         entry_ready_o,
    input  spill_entry_t entry_i,
    input  logic         entry_error_i,

    // Blocks for the unpacker
    output logic       job_valid_o,
    input  logic       job_ready_i,
    output spill_job_t job_o,

    // Entries consumed, and the range lost behind entries that could not be read
    output dram_word_t   freed_blocks_o,
    output logic         error_valid_o,
    input  logic         error_ready_i,
    output spill_error_t error_o,
    output logic         idle_o
);

  `include "gfh_assert.svh"

  localparam int unsigned SeqLow = SEQ_WIDTH / 2;
  localparam int unsigned WordShift = $clog2(DRAM_BEAT_BYTES);
  localparam int unsigned LostWide = SPILL_TOTAL_WIDTH + SEQ_WIDTH;

  typedef enum logic [2:0] {
    ENTRY_IDLE   = 3'd0,
    ENTRY_SUM    = 3'd1,
    ENTRY_CARRY  = 3'd2,
    ENTRY_WRAP   = 3'd3,
    ENTRY_DECIDE = 3'd4,
    ENTRY_REPORT = 3'd5,
    ENTRY_JOB    = 3'd6
  } entry_state_e;

  entry_state_e                         state_q;
  // The check and spare fields are tested as the entry arrives, so they are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  spill_entry_t                         entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 check_ok_q;
  spill_check_t                         expect_check_q;
  spill_total_t                         expect_total_q;
  dram_word_t                           expect_addr_q;
  seq_t                                 expect_seq_q;
  logic                                 expect_seq_valid_q;
  logic                                 resync_q;
  dram_word_t                           freed_q;

  // Sums over the entry, a half per stage
  dram_word_t                           addr_word;
  seq_t                                 first;
  logic         [SPILL_BYTES_WIDTH-1:0] words_q;
  logic         [             SeqLow:0] end_low_q;
  logic         [             SeqLow:0] last_low_q;
  logic         [             SeqLow:0] before_low_q;
  logic         [             SeqLow:0] fallback_low_q;
  spill_total_t                         total_end_q;
  spill_total_t                         lost_q;
  logic                                 total_match_q;
  logic                                 addr_match_q;
  seq_t                                 end_seq_q;
  seq_t                                 last_seq_q;
  seq_t                                 before_seq_q;
  seq_t                                 fallback_q;
  dram_word_t                           addr_end_q;
  logic         [    DRAM_WORD_WIDTH:0] skip_diff_q;
  dram_word_t                           addr_next_q;
  dram_word_t                           skip_q;
  logic                                 accept;
  logic                                 lost;

  logic                                 job_valid_q;
  spill_job_t                           job_q;
  logic                                 error_valid_q;
  spill_error_t                         error_q;

  assign addr_word = entry_q.addr[DRAM_ADDR_WIDTH-1:WordShift];
  assign first = seq_t'(entry_q.first);
  assign entry_ready_o = (state_q == ENTRY_IDLE) && !job_valid_q;

  // Accept an entry that reads back whole and, outside a resync, follows the last one
  assign accept = check_ok_q && (resync_q || (total_match_q && addr_match_q));
  assign lost = resync_q && (lost_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= ENTRY_IDLE;
      check_ok_q         <= 1'b0;
      expect_check_q     <= '0;
      expect_total_q     <= '0;
      expect_addr_q      <= '0;
      expect_seq_q       <= '0;
      expect_seq_valid_q <= 1'b0;
      resync_q           <= 1'b0;
      freed_q            <= '0;
      job_valid_q        <= 1'b0;
      error_valid_q      <= 1'b0;
    end else begin
      unique case (state_q)
        ENTRY_IDLE: begin
          if (entry_valid_i && entry_ready_o) begin
            check_ok_q     <= !entry_error_i && (entry_i.check == expect_check_q);
            expect_check_q <= expect_check_q + 1'b1;
            freed_q        <= freed_q + 1'b1;
            state_q        <= ENTRY_SUM;
          end
        end
        ENTRY_SUM:   state_q <= ENTRY_CARRY;
        ENTRY_CARRY: state_q <= ENTRY_WRAP;
        ENTRY_WRAP:  state_q <= ENTRY_DECIDE;
        ENTRY_DECIDE: begin
          if (!accept) begin
            resync_q <= 1'b1;
            state_q  <= ENTRY_IDLE;
          end else begin
            resync_q           <= 1'b0;
            expect_total_q     <= total_end_q;
            expect_addr_q      <= addr_next_q;
            expect_seq_q       <= end_seq_q;
            expect_seq_valid_q <= 1'b1;
            error_valid_q      <= lost;
            state_q            <= lost ? ENTRY_REPORT : ENTRY_JOB;
          end
        end
        ENTRY_REPORT: begin
          if (error_ready_i) begin
            error_valid_q <= 1'b0;
            state_q       <= ENTRY_JOB;
          end
        end
        ENTRY_JOB: begin
          job_valid_q <= 1'b1;
          state_q     <= ENTRY_IDLE;
        end
        default:     state_q <= ENTRY_IDLE;
      endcase
      if (job_valid_q && job_ready_i) begin
        job_valid_q <= 1'b0;
      end
      if (restart_i) begin
        expect_addr_q <= base_i;
      end
    end
  end

  // Work out the block's sums over three stages
  always_ff @(posedge clk_i) begin
    if ((state_q == ENTRY_IDLE) && entry_valid_i && entry_ready_o) begin
      entry_q <= entry_i;
    end
    if (state_q == ENTRY_SUM) begin
      words_q       <= (entry_q.bytes + SPILL_BYTES_WIDTH'(DRAM_BEAT_BYTES - 1)) >> WordShift;
      end_low_q     <= {1'b0, first[SeqLow-1:0]} + (SeqLow + 1)'(entry_q.count);
      last_low_q    <= {1'b0, first[SeqLow-1:0]} + (SeqLow + 1)'(entry_q.count) - 1'b1;
      before_low_q  <= {1'b0, first[SeqLow-1:0]} - 1'b1;
      total_end_q   <= entry_q.total + spill_total_t'(entry_q.count);
      lost_q        <= entry_q.total - expect_total_q;
      total_match_q <= entry_q.total == expect_total_q;
      addr_match_q  <= addr_word == expect_addr_q;
    end
    if (state_q == ENTRY_CARRY) begin
      end_seq_q <= {first[SEQ_WIDTH-1:SeqLow] + end_low_q[SeqLow], end_low_q[SeqLow-1:0]};
      last_seq_q <= {first[SEQ_WIDTH-1:SeqLow] + last_low_q[SeqLow], last_low_q[SeqLow-1:0]};
      before_seq_q <= {first[SEQ_WIDTH-1:SeqLow] - before_low_q[SeqLow], before_low_q[SeqLow-1:0]};
      fallback_low_q <= {1'b0, first[SeqLow-1:0]} - (SeqLow + 1)'(lost_q);
      addr_end_q <= addr_word + dram_word_t'(words_q);
      skip_diff_q <= {1'b0, addr_word} - {1'b0, expect_addr_q};
    end
    if (state_q == ENTRY_WRAP) begin
      fallback_q <= {
        first[SEQ_WIDTH-1:SeqLow] - fallback_low_q[SeqLow] -
                      (SEQ_WIDTH - SeqLow)'(LostWide'(lost_q) >> SeqLow),
        fallback_low_q[SeqLow-1:0]
      };
      addr_next_q <= (addr_end_q > last_i) ? addr_end_q - size_i : addr_end_q;
      skip_q      <= skip_diff_q[DRAM_WORD_WIDTH] ?
          skip_diff_q[DRAM_WORD_WIDTH-1:0] + size_i : skip_diff_q[DRAM_WORD_WIDTH-1:0];
    end
    if ((state_q == ENTRY_DECIDE) && accept) begin
      job_q <= '{
          skip: resync_q ? skip_q : '0,
          discard: entry_q.discard,
          first: first,
          last: last_seq_q,
          base_time: time_t'(entry_q.base_time),
          count: entry_q.count,
          words: spill_words_t'(words_q),
          epoch: entry_q.epoch,
          total: entry_q.total,
          total_end: total_end_q
      };
      error_q <= '{first: expect_seq_valid_q ? expect_seq_q : fallback_q, last: before_seq_q};
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o = job_q;
  assign freed_blocks_o = freed_q;
  assign error_valid_o = error_valid_q;
  assign error_o = error_q;
  assign idle_o = (state_q == ENTRY_IDLE) && !job_valid_q;

  `GFH_ASSERT_HANDSHAKE(job_stable, job_valid_o, job_ready_i, job_o)
  `GFH_ASSERT_HANDSHAKE(error_stable, error_valid_o, error_ready_i, error_o)
  `GFH_ASSERT(block_has_messages, job_valid_o |-> job_o.count != '0)
  `GFH_ASSERT_KNOWN(state_known, {state_q, job_valid_q, error_valid_q})

  `GFH_COVER(resync_seen, (state_q == ENTRY_DECIDE) && accept && resync_q)
  `GFH_COVER(entry_refused, (state_q == ENTRY_DECIDE) && !accept)

endmodule
