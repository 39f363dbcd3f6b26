// Hold entry discard

module gfh_hold_discard
  import gfh_pkg::*;
#(
    parameter int unsigned BANKS = HOLD_BANKS
) (
    input  logic                                                     clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                     push_i,
    output logic                                                     push_ready_o,
    input  logic        [HOLD_INDEX_WIDTH-1:0]                       push_idx_i,
    // Write ports and their bank slots
    input  logic        [                 1:0]                       wr_busy_i,
    input  logic        [                 1:0][HOLD_INDEX_WIDTH-1:0] wr_idx_i,
    input  logic        [                 1:0][           BANKS-1:0] slot_valid_i,
    input  logic        [                 1:0][           BANKS-1:0] slot_written_i,
    // Map and link reads
    output logic                                                     map_re_o,
    output logic        [HOLD_INDEX_WIDTH-1:0]                       map_idx_o,
    input  logic                                                     map_grant_i,
    input  hold_entry_t                                              map_data_i,
    output logic                                                     link_re_o,
    output logic                                                     link_replay_o,
    output logic        [ HOLD_CELL_WIDTH-1:0]                       link_addr_o,
    input  logic                                                     link_grant_i,
    input  logic        [ HOLD_CELL_WIDTH-1:0]                       link_data_i,
    // Freed cells and the cleared entry
    output logic                                                     free_o,
    output logic        [ HOLD_CELL_WIDTH-1:0]                       free_cell_o,
    output logic                                                     clear_o,
    output logic        [HOLD_INDEX_WIDTH-1:0]                       clear_idx_o,
    output logic                                                     idle_o
);

  `include "gfh_assert.svh"

  typedef enum logic [2:0] {
    DISCARD_IDLE      = 3'd0,
    DISCARD_WRITER    = 3'd1,
    DISCARD_SLOTS     = 3'd2,
    DISCARD_MAP       = 3'd3,
    DISCARD_MAP_WAIT  = 3'd4,
    DISCARD_FREE      = 3'd5,
    DISCARD_LINK_WAIT = 3'd6
  } discard_e;

  discard_e                                   state_q;
  logic                                       queue_valid;
  logic                                       queue_pop;
  logic     [HOLD_INDEX_WIDTH-1:0]            idx;
  logic     [                 1:0][BANKS-1:0] pending_q;
  logic     [ HOLD_CELL_WIDTH-1:0]            cell_q;
  logic     [ MSG_CELLS_WIDTH-1:0]            left_q;
  logic                                       replay_q;
  logic                                       writer_done;

  gfh_fifo #(
      .WIDTH(HOLD_INDEX_WIDTH),
      .DEPTH(4)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i),
      .in_ready_o (push_ready_o),
      .in_data_i  (push_idx_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (idx),
      .count_o    ()
  );

  // Wait until the entry is written whole and every word of it has left the bank slots
  assign writer_done = !(wr_busy_i[0] && (wr_idx_i[0] == idx)) &&
      !(wr_busy_i[1] && (wr_idx_i[1] == idx));

  assign map_re_o = state_q == DISCARD_MAP;
  assign map_idx_o = idx;
  assign link_re_o = (state_q == DISCARD_FREE) && (left_q != MSG_CELLS_WIDTH'(1));
  assign link_replay_o = replay_q;
  assign link_addr_o = cell_q;

  // Free a cell only once its link has been read
  assign free_o = ((state_q == DISCARD_FREE) && (left_q == MSG_CELLS_WIDTH'(1))) ||
      (state_q == DISCARD_LINK_WAIT);
  assign free_cell_o = cell_q;
  assign clear_o = (state_q == DISCARD_FREE) && (left_q == MSG_CELLS_WIDTH'(1));
  assign clear_idx_o = idx;
  assign queue_pop = clear_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= DISCARD_IDLE;
      pending_q <= '0;
      cell_q    <= '0;
      left_q    <= '0;
      replay_q  <= 1'b0;
    end else begin
      unique case (state_q)
        DISCARD_IDLE: begin
          if (queue_valid) begin
            state_q <= DISCARD_WRITER;
          end
        end
        DISCARD_WRITER: begin
          if (writer_done) begin
            pending_q <= slot_valid_i & ~slot_written_i;
            state_q   <= DISCARD_SLOTS;
          end
        end
        DISCARD_SLOTS: begin
          pending_q <= pending_q & ~slot_written_i;
          if ((pending_q & ~slot_written_i) == '0) begin
            state_q <= DISCARD_MAP;
          end
        end
        DISCARD_MAP: begin
          if (map_grant_i) begin
            state_q <= DISCARD_MAP_WAIT;
          end
        end
        DISCARD_MAP_WAIT: begin
          cell_q   <= map_data_i.first_cell;
          left_q   <= msg_cells(map_data_i.desc.len);
          replay_q <= map_data_i.replay;
          state_q  <= DISCARD_FREE;
        end
        DISCARD_FREE: begin
          if (left_q == MSG_CELLS_WIDTH'(1)) begin
            state_q <= DISCARD_IDLE;
          end else if (link_grant_i) begin
            state_q <= DISCARD_LINK_WAIT;
          end
        end
        DISCARD_LINK_WAIT: begin
          cell_q  <= link_data_i;
          left_q  <= left_q - 1'b1;
          state_q <= DISCARD_FREE;
        end
        default: begin
          state_q <= DISCARD_IDLE;
        end
      endcase
    end
  end

  assign idle_o = (state_q == DISCARD_IDLE) && !queue_valid;

  // Checks
  `GFH_ASSERT(entry_matches,
              (state_q == DISCARD_MAP_WAIT) |-> (map_data_i.desc.seq[HOLD_INDEX_WIDTH-1:0] == idx))
  `GFH_ASSERT(cells_known, (state_q == DISCARD_FREE) |-> (left_q != '0))

endmodule
