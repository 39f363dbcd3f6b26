// Hold store

module gfh_hold
  import gfh_pkg::*;
#(
    // Data banks and drain entries, fewer only in a reduced layout
    parameter int unsigned BANKS         = HOLD_BANKS,
    parameter int unsigned DRAIN_ENTRIES = 8
) (
    input  logic                             clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  seq_t                             next_i,
    input  logic                             step_i,
    input  logic                             load_i,
    // Live writes
    input  logic                             live_valid_i,
    output logic                             live_ready_o,
    output logic                             live_refuse_o,
    output logic                             live_stored_o,
    input  msg_beat_t                        live_i,
    input  logic                             live_window_i,
    // Only the sequence and length of a head to come are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_desc_t                        live_ahead_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             live_moved_i,
    // Replay writes
    input  logic                             replay_valid_i,
    output logic                             replay_ready_o,
    output logic                             replay_refuse_o,
    output logic                             replay_stored_o,
    input  msg_beat_t                        replay_i,
    input  logic                             replay_window_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_desc_t                        replay_ahead_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             replay_moved_i,
    // Drain at next
    output logic                             drain_valid_o,
    input  logic                             drain_ready_i,
    output msg_beat_t                        drain_o,
    // Resolution of the open speculative frame
    input  logic                             commit_i,
    input  logic                             retract_i,
    // Discard everything held
    input  logic                             flush_i,
    // Status
    output logic                             empty_o,
    output logic                             live_idle_o,
    output logic                             busy_o,
    output logic                             has_next_o,
    output logic      [HOLD_COUNT_WIDTH-1:0] free_cells_o
);

  `include "gfh_assert.svh"

  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned BankAddrWidth = $clog2(HOLD_CELLS * 2 / BANKS);
  localparam int unsigned MapDepth = HOLD_WINDOW / 2;
  localparam int unsigned MaxCells = 1 << (MSG_LEN_WIDTH - 6);
  localparam bit ReserveCovers = HOLD_RESERVE >= MaxCells;

  // Check the bank count, because the second word of a cell goes to the bank with the top bit
  // flipped
  if ((BANKS < 2) || ((BANKS & (BANKS - 1)) != 0)) begin : g_banks_check
    $error("gfh_hold: BANKS must be a power of two and at least 2");
  end

  typedef logic [HOLD_INDEX_WIDTH-1:0] index_t;
  typedef logic [HOLD_CELL_WIDTH-1:0] cell_t;
  typedef logic [HOLD_COUNT_WIDTH-1:0] count_t;

  // Slot state per sequence in the window
  logic        [   HOLD_WINDOW-1:0]                           valid_q;
  logic        [   HOLD_WINDOW-1:0]                           spec_q;
  count_t                                                     entries_q;
  count_t                                                     avail_q;

  // Write ports: 0 live, 1 replay
  logic        [               1:0]                           wr_valid;
  logic        [               1:0]                           wr_ready;
  msg_beat_t   [               1:0]                           wr_beat;
  logic        [               1:0]                           wr_window;
  logic        [               1:0]                           wr_first;
  index_t      [               1:0]                           wr_new_idx;
  logic        [               1:0][     MSG_CELLS_WIDTH-1:0] wr_need;
  logic        [               1:0]                           wr_held;
  logic        [               1:0]                           wr_admit;
  logic        [               1:0]                           wr_map_grant;
  logic        [               1:0]                           wr_start_ready;
  logic        [               1:0]                           wr_start_ok;
  logic        [               1:0]                           wr_busy;
  index_t      [               1:0]                           wr_idx;
  logic        [               1:0][     MSG_BEATS_WIDTH-1:0] wr_words;
  logic        [               1:0]                           cell_valid;
  cell_t       [               1:0]                           cell_offer;
  logic        [               1:0]                           cell_take;
  logic        [               1:0][               BANKS-1:0] slot_free;
  logic        [               1:0][               BANKS-1:0] slot_valid;
  logic        [               1:0][               BANKS-1:0] slot_written;
  logic        [               1:0]                           slot_push;
  logic        [               1:0][           BankWidth-1:0] slot_bank;
  logic        [               1:0][       BankAddrWidth-1:0] slot_addr;
  logic        [               1:0][     HOLD_WORD_WIDTH-1:0] slot_data;
  logic        [               1:0]                           map_we;
  index_t      [               1:0]                           map_widx;
  hold_entry_t [               1:0]                           map_wentry;
  logic        [               1:0]                           mw_q;
  index_t      [               1:0]                           mw_idx_q;
  hold_entry_t [               1:0]                           mw_entry_q;
  logic        [               1:0][     MSG_CELLS_WIDTH-1:0] mw_need_q;
  logic                                                       mw_spec_q;
  logic        [               1:0]                           pending_hit;
  logic        [HOLD_COUNT_WIDTH:0]                           avail_free;
  logic        [               1:0]                           link_re;
  cell_t       [               1:0]                           link_raddr;
  cell_t       [               1:0]                           link_rdata;
  logic                                                       retract_busy_q;
  logic                                                       map_turn_q;

  // Slot lookup by a decoded index. Both halves of the index are decoded and the held bits are
  // reduced row by row, so the index drives no deep mux tree.
  localparam int unsigned ColumnWidth = HOLD_INDEX_WIDTH / 2;
  localparam int unsigned Columns = 1 << ColumnWidth;
  localparam int unsigned Rows = HOLD_WINDOW / Columns;

  function automatic logic slot_held(input logic [HOLD_WINDOW-1:0] held, input index_t idx);
    logic [Columns-1:0] column;
    logic [Rows-1:0] row;
    logic [Rows-1:0] row_held;
    column = Columns'(1) << idx[ColumnWidth-1:0];
    row = Rows'(1) << (idx >> ColumnWidth);
    for (int r = 0; r < Rows; r++) begin
      row_held[r] = |(held[r*Columns+:Columns] & column);
    end
    return |(row_held & row);
  endfunction

  // Map writes of a slot still on their way to its valid bit
  function automatic logic map_pending(input index_t idx);
    return (mw_q[0] && (mw_idx_q[0] == idx)) || (mw_q[1] && (mw_idx_q[1] == idx));
  endfunction

  // The drain's take clears its slot bits a cycle late, because the drain ready arrives late and
  // the clear reaches every slot. Each lookup of a slot bit leaves out the slot still to clear.
  logic   take_q;
  index_t take_idx_q;

  function automatic logic slot_taken(input index_t idx);
    return take_q && (take_idx_q == idx);
  endfunction

  assign wr_valid  = {replay_valid_i, live_valid_i};
  assign wr_beat   = {replay_i, live_i};
  assign wr_window = {replay_window_i, live_window_i};

  for (genvar p = 0; p < 2; p++) begin : g_first
    assign wr_first[p] = wr_valid[p] && wr_beat[p].first;
    assign wr_new_idx[p] = wr_beat[p].desc.seq[HOLD_INDEX_WIDTH-1:0];
    assign wr_need[p] = msg_cells(wr_beat[p].desc.len);
  end

  // Decide in advance for each head a port can offer next cycle: the beat offered now, which
  // stays if the merge keeps its head, and the beat the merge moves to its head. The slot bits,
  // map writes and cells are taken as they will stand next cycle, and the write of the next cycle
  // only picks a decision by the moved flag. The answer then waits on no lookup of 1,024 slot
  // bits by a late index, nor on the count of free cells.
  index_t   [1:0][1:0]      look_idx;
  msg_len_t [1:0][1:0]      look_len;
  index_t   [1:0][1:0]      look_idx_q;
  msg_len_t [1:0][1:0]      look_len_q;
  logic     [1:0][1:0]      held_q;
  logic     [1:0][1:0]      pending_q;
  logic     [1:0][1:0]      room_q;
  logic     [1:0][1:0]      room_more_q;
  logic                     drain_free;
  logic     [1:0][1:0]      same_q;
  logic     [1:0]           moved;
  logic                     drain_take_first;
  index_t                   drain_take_idx;
  logic     [1:0]           free;
  logic                     discard_clear;
  index_t                   discard_clear_idx;

  assign look_idx[0] = {live_ahead_i.seq[HOLD_INDEX_WIDTH-1:0], wr_new_idx[0]};
  assign look_len[0] = {live_ahead_i.len, live_i.desc.len};
  assign look_idx[1] = {replay_ahead_i.seq[HOLD_INDEX_WIDTH-1:0], wr_new_idx[1]};
  assign look_len[1] = {replay_ahead_i.len, replay_i.desc.len};
  assign moved = {replay_moved_i, live_moved_i};

  // Count the free cells of the next cycle
  assign avail_free = {1'b0, avail_q} - (mw_q[0] ? (HOLD_COUNT_WIDTH + 1)'(mw_need_q[0]) : '0) -
      (mw_q[1] ? (HOLD_COUNT_WIDTH + 1)'(mw_need_q[1]) : '0);

  // Compare the room for each pair of map writes the cycle can make, so the late map writes only
  // pick a finished compare
  typedef logic [HOLD_COUNT_WIDTH+1:0] room_t;

  room_t                                 avail_after;
  room_t [3:0]                           write_need;
  logic  [1:0][1:0][MSG_CELLS_WIDTH-1:0] look_cells;
  room_t [1:0][1:0]                      room_need;
  logic  [1:0][1:0][                3:0] room_by_write;
  logic  [1:0][1:0][                3:0] room_more_by_write;

  assign avail_after = room_t'(avail_free) + room_t'(free[1]);

  for (genvar w = 0; w < 4; w++) begin : g_write_need
    assign write_need[w] = ((w % 2 == 1) ? room_t'(wr_need[0]) : '0) +
        ((w / 2 == 1) ? room_t'(wr_need[1]) : '0);
  end

  for (genvar p = 0; p < 2; p++) begin : g_room
    for (genvar c = 0; c < 2; c++) begin : g_head
      assign look_cells[p][c] = msg_cells(look_len[p][c]);
      assign room_need[p][c]  = room_t'(look_cells[p][c]) + ((p == 0) ? room_t'(HOLD_RESERVE) : '0);
      for (genvar w = 0; w < 4; w++) begin : g_write
        assign room_by_write[p][c][w] = avail_after >= room_need[p][c] + write_need[w];
        assign room_more_by_write[p][c][w] =
            avail_after + room_t'(1) >= room_need[p][c] + write_need[w];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 2; c++) begin
        look_idx_q[p][c] <= look_idx[p][c];
        look_len_q[p][c] <= look_len[p][c];
        held_q[p][c] <= (slot_held(valid_q, look_idx[p][c]) && !slot_taken(look_idx[p][c]) &&
                         !(drain_take_first && (drain_take_idx == look_idx[p][c])) &&
                         !(discard_clear && (discard_clear_idx == look_idx[p][c]))) ||
            map_pending(look_idx[p][c]);
        pending_q[p][c] <= (map_we[0] && (map_widx[0] == look_idx[p][c])) ||
            (map_we[1] && (map_widx[1] == look_idx[p][c]));
        room_q[p][c] <= room_by_write[p][c][map_we];
        room_more_q[p][c] <= room_more_by_write[p][c][map_we];
        same_q[p][c] <= look_idx[0][p] == look_idx[1][c];
      end
    end
  end

  // Pick the decision of the head offered by the moved flags, which come late. The cell the
  // drain freed counts a cycle late, since the drain decides it late in the cycle. Once live is
  // admitted the reserve still holds the largest replay message, so the replay port need not
  // wait for the live decision of the same cycle.
  logic [1:0] wr_ok;
  logic [1:0] wr_fit;
  logic       same_sel;

  for (genvar p = 0; p < 2; p++) begin : g_pick
    logic [1:0] ok;

    assign ok[0] = !held_q[p][0] && !pending_q[p][0] &&
        (drain_free ? room_more_q[p][0] : room_q[p][0]);
    assign ok[1] = !held_q[p][1] && !pending_q[p][1] &&
        (drain_free ? room_more_q[p][1] : room_q[p][1]);
    assign wr_ok[p] = moved[p] ? ok[1] : ok[0];
    assign wr_held[p] = moved[p] ? held_q[p][1] : held_q[p][0];
    assign pending_hit[p] = moved[p] ? pending_q[p][1] : pending_q[p][0];
  end

  assign same_sel = same_q[moved[0]][moved[1]];

  if (ReserveCovers) begin : g_replay_fit
    assign wr_fit = wr_ok;
  end else begin : g_replay_fit_small
    // Leave the live cells of the cycle out of the room of a replay message
    assign wr_fit[0] = wr_ok[0];
    assign wr_fit[1] = !wr_held[1] && !pending_hit[1] &&
        (avail_free >= ({1'b0, count_t'(wr_need[1])} +
                        ((wr_first[0] && wr_admit[0]) ? {1'b0, count_t'(wr_need[0])} : '0)));
  end

  assign wr_admit[0] = wr_window[0] && wr_fit[0];
  assign wr_admit[1] = wr_window[1] && wr_fit[1] && !(wr_first[0] && same_sel);

  // One map write per bank and cycle, the two heads taking turns on a clash. The grant reads the
  // heads whether or not they are written, so the readies wait on no valid. The turn passes to
  // the other port only if it waits, so a head that is not written never holds up the other.
  logic [1:0] head_first;
  logic       map_clash;

  assign head_first = {replay_i.first, live_i.first};
  assign map_clash = head_first[0] && head_first[1] && (wr_new_idx[0][0] == wr_new_idx[1][0]);
  assign wr_map_grant = !map_clash ? head_first : (map_turn_q ? 2'b10 : 2'b01);

  assign wr_start_ready = wr_map_grant & {2{!retract_busy_q}};
  assign wr_start_ok = wr_admit & wr_start_ready;
  // Answer for the head offered whether or not it is written this cycle. The merge applies its
  // own window, the clash with a live write of the same slot and the retract wait, so the answer
  // waits on no part of the write.
  assign live_refuse_o = !wr_fit[0];
  assign replay_refuse_o = !wr_fit[1];
  assign live_stored_o = wr_held[0] || pending_hit[0];
  assign replay_stored_o = wr_held[1] || pending_hit[1];
  assign live_ready_o = wr_ready[0];
  assign replay_ready_o = wr_ready[1];

  for (genvar p = 0; p < 2; p++) begin : g_write
    gfh_hold_write #(
        .REPLAY(p == 1),
        .BANKS (BANKS)
    ) u_write (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .in_valid_i   (wr_valid[p]),
        .in_ready_o   (wr_ready[p]),
        .in_i         (wr_beat[p]),
        .start_ready_i(wr_start_ready[p]),
        .start_ok_i   (wr_start_ok[p]),
        .cell_valid_i (cell_valid[p]),
        .cell_i       (cell_offer[p]),
        .cell_take_o  (cell_take[p]),
        .slot_free_i  (slot_free[p]),
        .slot_push_o  (slot_push[p]),
        .slot_bank_o  (slot_bank[p]),
        .slot_addr_o  (slot_addr[p]),
        .slot_data_o  (slot_data[p]),
        .map_we_o     (map_we[p]),
        .map_idx_o    (map_widx[p]),
        .map_entry_o  (map_wentry[p]),
        .link_re_i    (link_re[p]),
        .link_raddr_i (link_raddr[p]),
        .link_rdata_o (link_rdata[p]),
        .busy_o       (wr_busy[p]),
        .idx_o        (wr_idx[p]),
        .words_o      (wr_words[p])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_turn_q <= 1'b0;
    end else if (map_clash) begin
      map_turn_q <= map_turn_q ? !wr_valid[0] : wr_valid[1];
    end
  end

  // Data banks
  logic                            read;
  logic [           BankWidth-1:0] read_bank;
  logic [       BankAddrWidth-1:0] read_addr;
  logic                            read_grant;
  logic [     HOLD_WORD_WIDTH-1:0] read_data;
  logic                            banks_idle;

  gfh_hold_banks #(
      .BANKS(BANKS)
  ) u_banks (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (slot_push),
      .push_bank_i   (slot_bank),
      .push_addr_i   (slot_addr),
      .push_data_i   (slot_data),
      .slot_free_o   (slot_free),
      .slot_valid_o  (slot_valid),
      .slot_written_o(slot_written),
      .read_i        (read),
      .read_bank_i   (read_bank),
      .read_addr_i   (read_addr),
      .read_grant_o  (read_grant),
      .read_data_o   (read_data),
      .idle_o        (banks_idle)
  );

  // Free cells
  cell_t  [1:0] free_cell;
  count_t       free_count;

  gfh_hold_free u_free (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .offer_valid_o(cell_valid),
      .offer_cell_o (cell_offer),
      .take_i       (cell_take),
      .free_i       (free),
      .free_cell_i  (free_cell),
      .return_o     (drain_free),
      .free_count_o (free_count)
  );

  // Map, two banks by the low index bit, the discard engine reading first
  logic        drain_map_re;
  index_t      drain_fetch_idx;
  logic        drain_map_grant;
  hold_entry_t drain_map_data;
  logic        discard_map_re;
  index_t      discard_map_idx;
  logic        discard_map_grant;
  hold_entry_t discard_map_data;
  hold_entry_t map_rdata         [2];
  logic        drain_bank_q;
  logic        discard_bank_q;

  assign discard_map_grant = discard_map_re;
  assign drain_map_grant = drain_map_re &&
      !(discard_map_re && (discard_map_idx[0] == drain_fetch_idx[0]));

  for (genvar b = 0; b < 2; b++) begin : g_map
    logic                               we;
    logic                               re;
    logic        [HOLD_INDEX_WIDTH-2:0] waddr;
    logic        [HOLD_INDEX_WIDTH-2:0] raddr;
    hold_entry_t                        wentry;

    assign we = (mw_q[0] && (mw_idx_q[0][0] == b[0])) || (mw_q[1] && (mw_idx_q[1][0] == b[0]));
    assign waddr = (mw_q[0] && (mw_idx_q[0][0] == b[0])) ? mw_idx_q[0][HOLD_INDEX_WIDTH-1:1] :
        mw_idx_q[1][HOLD_INDEX_WIDTH-1:1];
    assign wentry = (mw_q[0] && (mw_idx_q[0][0] == b[0])) ? mw_entry_q[0] : mw_entry_q[1];
    assign re = (discard_map_grant && (discard_map_idx[0] == b[0])) ||
        (drain_map_grant && (drain_fetch_idx[0] == b[0]));
    assign raddr = (discard_map_grant && (discard_map_idx[0] == b[0])) ?
        discard_map_idx[HOLD_INDEX_WIDTH-1:1] : drain_fetch_idx[HOLD_INDEX_WIDTH-1:1];

    gfh_ram_1r1w #(
        .WIDTH(HOLD_ENTRY_WIDTH),
        .DEPTH(MapDepth)
    ) u_map (
        .clk_i  (clk_i),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wentry),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(map_rdata[b])
    );

    `GFH_ASSERT(one_map_write, !(map_we[0] && map_we[1] && (map_widx[0][0] == map_widx[1][0])))
  end

  // Register the map write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mw_q      <= '0;
      mw_spec_q <= 1'b0;
    end else begin
      mw_q      <= map_we;
      mw_spec_q <= live_i.desc.flags.speculative && !commit_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      if (map_we[p]) begin
        mw_idx_q[p]   <= map_widx[p];
        mw_entry_q[p] <= map_wentry[p];
        mw_need_q[p]  <= wr_need[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_map_grant) begin
      drain_bank_q <= drain_fetch_idx[0];
    end
    if (discard_map_grant) begin
      discard_bank_q <= discard_map_idx[0];
    end
  end

  assign drain_map_data   = map_rdata[drain_bank_q];
  assign discard_map_data = map_rdata[discard_bank_q];

  // Links, the drain reading first
  logic  drain_link_re;
  logic  drain_link_replay;
  cell_t drain_link_addr;
  logic  discard_link_re;
  logic  discard_link_replay;
  cell_t discard_link_addr;
  logic  discard_link_grant;
  logic  drain_link_q;
  logic  discard_link_q;

  assign discard_link_grant = discard_link_re &&
      !(drain_link_re && (drain_link_replay == discard_link_replay));

  for (genvar p = 0; p < 2; p++) begin : g_link
    assign link_re[p] = (drain_link_re && (drain_link_replay == p[0])) ||
        (discard_link_grant && (discard_link_replay == p[0]));
    assign link_raddr[p] = (drain_link_re && (drain_link_replay == p[0])) ? drain_link_addr :
        discard_link_addr;
  end

  always_ff @(posedge clk_i) begin
    if (drain_link_re) begin
      drain_link_q <= drain_link_replay;
    end
    if (discard_link_grant) begin
      discard_link_q <= discard_link_replay;
    end
  end

  // Drain
  index_t next_idx;
  logic   drain_flush;
  logic   drain_idle;
  logic   drain_own_step;
  logic   drain_fetch_valid;
  logic   drain_offer_first;
  logic   drain_offer_free;

  assign next_idx = next_i[HOLD_INDEX_WIDTH-1:0];
  assign drain_fetch_valid = valid_q[drain_fetch_idx] && !slot_taken(drain_fetch_idx);
  assign drain_take_first = drain_ready_i && drain_offer_first;
  assign free[0] = drain_ready_i && drain_offer_free;
  assign drain_own_step = drain_take_first;
  assign drain_flush = (step_i && !drain_own_step) || load_i || retract_i || flush_i;

  gfh_hold_drain #(
      .BANKS  (BANKS),
      .ENTRIES(DRAIN_ENTRIES)
  ) u_drain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .next_idx_i   (next_idx),
      .flush_i      (drain_flush),
      .block_i      (retract_busy_q),
      .commit_i     (commit_i),
      .fetch_idx_o  (drain_fetch_idx),
      .fetch_valid_i(drain_fetch_valid),
      .fetch_spec_i (spec_q[drain_fetch_idx]),
      .map_re_o     (drain_map_re),
      .map_grant_i  (drain_map_grant),
      .map_data_i   (drain_map_data),
      .wr_busy_i    (wr_busy),
      .wr_idx_i     (wr_idx),
      .wr_words_i   (wr_words),
      .link_re_o    (drain_link_re),
      .link_replay_o(drain_link_replay),
      .link_addr_o  (drain_link_addr),
      .link_grant_i (drain_link_re),
      .link_data_i  (link_rdata[drain_link_q]),
      .read_o       (read),
      .read_bank_o  (read_bank),
      .read_addr_o  (read_addr),
      .read_grant_i (read_grant),
      .read_data_i  (read_data),
      .out_valid_o  (drain_valid_o),
      .out_ready_i  (drain_ready_i),
      .out_o        (drain_o),
      .offer_first_o(drain_offer_first),
      .take_idx_o   (drain_take_idx),
      .offer_free_o (drain_offer_free),
      .free_cell_o  (free_cell[0]),
      .idle_o       (drain_idle)
  );

  // Discards: a copy passed over at next, the entries of a retracted frame, or every entry
  logic   pending_next;
  logic   sweep;
  logic   sweep_at_next;
  logic   walk_all_q;
  logic   walk_q;
  index_t walk_idx_q;
  index_t walk_end_q;
  logic   walk_hit;
  logic   walk_step;
  logic   discard_push;
  index_t discard_push_idx;
  logic   discard_ready;
  logic   discard_idle;
  logic   spec_any_q;
  index_t spec_low_q;
  index_t spec_high_q;
  logic   next_valid;
  logic   walk_valid;

  assign next_valid = valid_q[next_idx] && !slot_taken(next_idx);
  assign walk_valid = valid_q[walk_idx_q] && !slot_taken(walk_idx_q);
  assign sweep_at_next = step_i && (next_valid || pending_next);
  assign sweep = sweep_at_next && !drain_own_step;
  assign pending_next = map_pending(next_idx);
  assign walk_hit = walk_q && walk_valid && (spec_q[walk_idx_q] || walk_all_q);
  // A walk runs only while the drain is flushed and blocked, so the drain's late take picks
  // neither the pushed index nor the step of the walk
  assign walk_step = walk_q && (!walk_hit || (discard_ready && !sweep_at_next));
  assign discard_push = sweep || (walk_hit && discard_ready);
  assign discard_push_idx = sweep_at_next ? next_idx : walk_idx_q;

  gfh_hold_discard #(
      .BANKS(BANKS)
  ) u_discard (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (discard_push),
      .push_ready_o  (discard_ready),
      .push_idx_i    (discard_push_idx),
      .wr_busy_i     (wr_busy),
      .wr_idx_i      (wr_idx),
      .slot_valid_i  (slot_valid),
      .slot_written_i(slot_written),
      .map_re_o      (discard_map_re),
      .map_idx_o     (discard_map_idx),
      .map_grant_i   (discard_map_grant),
      .map_data_i    (discard_map_data),
      .link_re_o     (discard_link_re),
      .link_replay_o (discard_link_replay),
      .link_addr_o   (discard_link_addr),
      .link_grant_i  (discard_link_grant),
      .link_data_i   (link_rdata[discard_link_q]),
      .free_o        (free[1]),
      .free_cell_o   (free_cell[1]),
      .clear_o       (discard_clear),
      .clear_idx_o   (discard_clear_idx),
      .idle_o        (discard_idle)
  );

  // Walk the retracted frame's range, or the whole window for a flush, while writes and the
  // drain wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_all_q     <= 1'b0;
      walk_q         <= 1'b0;
      walk_idx_q     <= '0;
      walk_end_q     <= '0;
      retract_busy_q <= 1'b0;
      spec_any_q     <= 1'b0;
      spec_low_q     <= '0;
      spec_high_q    <= '0;
    end else begin
      if (flush_i) begin
        walk_all_q     <= 1'b1;
        walk_q         <= 1'b1;
        walk_idx_q     <= next_idx;
        walk_end_q     <= next_idx - 1'b1;
        retract_busy_q <= 1'b1;
      end else if (retract_i) begin
        walk_q         <= spec_any_q;
        walk_idx_q     <= spec_low_q;
        walk_end_q     <= spec_high_q;
        retract_busy_q <= 1'b1;
      end else if (walk_step) begin
        walk_q     <= walk_idx_q != walk_end_q;
        walk_idx_q <= walk_idx_q + 1'b1;
      end else if (retract_busy_q && !walk_q && discard_idle && !discard_push) begin
        walk_all_q     <= 1'b0;
        retract_busy_q <= 1'b0;
      end

      if (commit_i || retract_i || flush_i) begin
        spec_any_q <= 1'b0;
      end else if (mw_q[0] && mw_spec_q) begin
        spec_any_q  <= 1'b1;
        spec_high_q <= mw_idx_q[0];
        if (!spec_any_q) begin
          spec_low_q <= mw_idx_q[0];
        end
      end
    end
  end

  // Look up the slot at next for the next cycle, both where next stays and one on, so the
  // merge reads it from a flop. A load moves next anywhere, so the slot counts as held for the
  // cycle after it. A drain take clears the slot at next only as next steps past it.
  logic   [HOLD_WINDOW-1:0] valid_ahead;
  index_t                   next_ahead_idx;
  logic                     has_stay;
  logic                     has_step;
  logic                     has_next_q;

  assign valid_ahead = {valid_q[0], valid_q[HOLD_WINDOW-1:1]};
  assign next_ahead_idx = next_idx + 1'b1;

  function automatic logic slot_set(input index_t idx);
    return map_pending(idx) || (map_we[0] && (map_widx[0] == idx)) ||
        (map_we[1] && (map_widx[1] == idx));
  endfunction

  assign has_stay = (next_valid && !(discard_clear && (discard_clear_idx == next_idx))) ||
      slot_set(
      next_idx
  );
  assign has_step = (valid_ahead[next_idx] && !slot_taken(next_ahead_idx) &&
                     !(discard_clear && (discard_clear_idx == next_ahead_idx))) ||
      slot_set(
      next_ahead_idx
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_next_q <= 1'b0;
    end else if (load_i) begin
      has_next_q <= 1'b1;
    end else begin
      has_next_q <= step_i ? has_step : has_stay;
    end
  end

  // Slot bits and counts, the drain's take and free of the cycle only selecting
  logic   [1:0] free_now;
  count_t       entries_base;
  count_t       avail_base;

  assign free_now = free;
  assign entries_base = entries_q + count_t'(mw_q[0]) + count_t'(mw_q[1]) -
      count_t'(discard_clear);
  assign avail_base = avail_q - (mw_q[0] ? count_t'(mw_need_q[0]) : '0) -
      (mw_q[1] ? count_t'(mw_need_q[1]) : '0) + count_t'(free_now[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      spec_q     <= '0;
      entries_q  <= '0;
      avail_q    <= count_t'(HOLD_CELLS);
      take_q     <= 1'b0;
      take_idx_q <= '0;
    end else begin
      take_q <= drain_take_first;
      if (drain_take_first) begin
        take_idx_q <= drain_take_idx;
      end
      if (take_q) begin
        valid_q[take_idx_q] <= 1'b0;
        spec_q[take_idx_q]  <= 1'b0;
      end
      if (discard_clear) begin
        valid_q[discard_clear_idx] <= 1'b0;
        spec_q[discard_clear_idx]  <= 1'b0;
      end
      if (commit_i) begin
        spec_q <= '0;
      end
      for (int p = 0; p < 2; p++) begin
        if (mw_q[p]) begin
          valid_q[mw_idx_q[p]] <= 1'b1;
          spec_q[mw_idx_q[p]]  <= (p == 0) && mw_spec_q && !commit_i;
        end
      end
      entries_q <= drain_take_first ? entries_base - 1'b1 : entries_base;
      avail_q   <= free_now[0] ? avail_base + 1'b1 : avail_base;
    end
  end

  assign empty_o = (entries_q == '0) && (mw_q == '0) && !wr_busy[0] && !wr_busy[1] && drain_idle &&
      discard_idle && !retract_busy_q && banks_idle;
  assign live_idle_o = !wr_busy[0] && !mw_q[0];
  assign busy_o = retract_busy_q;
  assign has_next_o = has_next_q;
  assign free_cells_o = avail_q;

  // Checks
  `GFH_ASSERT(has_next_exact, !$past(load_i) |-> has_next_q == (next_valid || pending_next))
  `GFH_ASSERT(drain_take_steps, drain_take_first |-> step_i || load_i)
  `GFH_ASSERT(avail_bound, avail_free <= {1'b0, free_count})
  `GFH_ASSERT(entries_bound, 32'(entries_q) <= HOLD_WINDOW)
  `GFH_ASSERT(no_double_clear,
              !(drain_take_first && discard_clear && (drain_take_idx == discard_clear_idx)))
  `GFH_ASSERT(set_free_slot, mw_q[0] |-> !valid_q[mw_idx_q[0]] || slot_taken(mw_idx_q[0]))
  `GFH_ASSERT(set_free_slot_replay,
              mw_q[1] |-> !valid_q[mw_idx_q[1]] || slot_taken(mw_idx_q[1]))
  `GFH_ASSERT(avail_covers_pending, avail_free <= {1'b0, avail_q})
  `GFH_ASSERT(sweep_has_room, sweep |-> discard_ready)
  `GFH_ASSERT(walk_without_drain, walk_q |-> !drain_offer_first)
  `GFH_ASSERT(
      drain_at_next,
      drain_valid_o && drain_o.first && !retract_busy_q |-> (drain_o.desc.seq == next_i) || step_i || load_i)
  `GFH_ASSERT(decided_live, wr_first[0] |-> (look_idx_q[0][moved[0]] == wr_new_idx[0]) &&
              (look_len_q[0][moved[0]] == live_i.desc.len))
  `GFH_ASSERT(decided_replay, wr_first[1] |-> (look_idx_q[1][moved[1]] == wr_new_idx[1]) &&
              (look_len_q[1][moved[1]] == replay_i.desc.len))
  `GFH_ASSERT(decided_room, wr_first[0] |-> wr_ok[0] == (!wr_held[0] && !pending_hit[0] &&
              (avail_free >= ({1'b0, count_t'(wr_need[0])} +
                              (HOLD_COUNT_WIDTH + 1)'(HOLD_RESERVE)))))
  `GFH_ASSERT(decided_held, wr_first[0] |-> wr_held[0] ==
              (slot_held(valid_q, wr_new_idx[0]) && !slot_taken(wr_new_idx[0])))
  `GFH_ASSERT(decided_pending, wr_first[0] |-> pending_hit[0] == map_pending(wr_new_idx[0]))
  `GFH_ASSERT(decided_room_replay, wr_first[1] && ReserveCovers |-> wr_ok[1] == (!wr_held[1] &&
              !pending_hit[1] && (avail_free >= {1'b0, count_t'(wr_need[1])})))
  `GFH_ASSERT(decided_held_replay, wr_first[1] |-> wr_held[1] ==
              (slot_held(valid_q, wr_new_idx[1]) && !slot_taken(wr_new_idx[1])))
  `GFH_ASSERT(decided_pending_replay,
              wr_first[1] |-> pending_hit[1] == map_pending(wr_new_idx[1]))
  `GFH_ASSERT(same_slot_picked,
              wr_first[0] && wr_first[1] |-> same_sel == (wr_new_idx[0] == wr_new_idx[1]))
  `GFH_ASSERT(refused_not_taken, live_refuse_o |-> !map_we[0])
  `GFH_ASSERT(refused_not_taken_replay, replay_refuse_o |-> !map_we[1])
  `GFH_ASSERT(admitted_unless_refused,
              wr_first[0] && !retract_busy_q |-> wr_admit[0] == (wr_window[0] && !live_refuse_o))
  `GFH_ASSERT(idle_writes_in_retract, retract_busy_q |-> !map_we[0] && !map_we[1])
  `GFH_ASSERT(flush_alone,
              flush_i |-> !retract_i && !commit_i && !retract_busy_q && !wr_busy[0] && !wr_busy[1])

endmodule
