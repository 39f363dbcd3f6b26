// Hold write port

module gfh_hold_write
  import gfh_pkg::*;
#(
    parameter  bit          REPLAY        = 1'b0,
    parameter  int unsigned BANKS         = HOLD_BANKS,
    localparam int unsigned BankWidth     = $clog2(BANKS),
    localparam int unsigned BankAddrWidth = $clog2(HOLD_CELLS * 2 / BANKS)
) (
    input  logic                                   clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                   in_valid_i,
    output logic                                   in_ready_o,
    input  msg_beat_t                              in_i,
    input  logic                                   start_ready_i,
    input  logic                                   start_ok_i,
    // Cell offered by the free list
    input  logic                                   cell_valid_i,
    input  logic        [     HOLD_CELL_WIDTH-1:0] cell_i,
    output logic                                   cell_take_o,
    // Bank write slot of this port
    input  logic        [               BANKS-1:0] slot_free_i,
    output logic                                   slot_push_o,
    output logic        [           BankWidth-1:0] slot_bank_o,
    output logic        [       BankAddrWidth-1:0] slot_addr_o,
    output logic        [     HOLD_WORD_WIDTH-1:0] slot_data_o,
    // Map entry of a new message
    output logic                                   map_we_o,
    output logic        [    HOLD_INDEX_WIDTH-1:0] map_idx_o,
    output hold_entry_t                            map_entry_o,
    // Links of this port's cells
    input  logic                                   link_re_i,
    input  logic        [     HOLD_CELL_WIDTH-1:0] link_raddr_i,
    output logic        [     HOLD_CELL_WIDTH-1:0] link_rdata_o,
    // Progress of the message being written
    output logic                                   busy_o,
    output logic        [    HOLD_INDEX_WIDTH-1:0] idx_o,
    output logic        [     MSG_BEATS_WIDTH-1:0] words_o
);

  `include "gfh_assert.svh"

  logic                        busy_q;
  logic [ MSG_BEATS_WIDTH-1:0] beat_q;
  logic [ MSG_BEATS_WIDTH-1:0] beats_q;
  logic [ HOLD_CELL_WIDTH-1:0] cell_q;
  logic [       MSG_WIDTH-1:0] half_q;
  logic [HOLD_INDEX_WIDTH-1:0] idx_q;
  logic [ MSG_BEATS_WIDTH-1:0] words_q;
  logic [ MSG_BEATS_WIDTH-1:0] beat;
  logic                        new_cell;
  logic                        push;
  logic [ HOLD_CELL_WIDTH-1:0] cur_cell;
  logic                        take;

  // A new cell every four beats, a bank word every two
  assign beat = in_i.first ? '0 : beat_q;
  assign new_cell = beat[1:0] == 2'd0;
  assign push = beat[0] || in_i.last;
  assign cur_cell = new_cell ? cell_i : cell_q;

  assign slot_bank_o = BankWidth'(cur_cell) ^ (BankWidth'(beat[1]) << (BankWidth - 1));
  assign slot_addr_o = BankAddrWidth'((32'(cur_cell) >> BankWidth) * 2 + 32'(beat[1]));
  assign slot_data_o = beat[0] ? {in_i.data, half_q} : {{MSG_WIDTH{1'b0}}, in_i.data};

  // The ready of a first beat leaves out its admission, which the sender reads as a refusal.
  // Both framings are worked out from registers, and the late first and last flags only pick.
  logic                 ready_first;
  logic                 ready_more;
  logic                 more_new_cell;
  logic [BankWidth-1:0] more_bank;

  assign more_new_cell = beat_q[1:0] == 2'd0;
  assign more_bank = BankWidth'(more_new_cell ? cell_i : cell_q) ^ (BankWidth'(beat_q[1]) << (BankWidth - 1));
  assign ready_first = start_ready_i && cell_valid_i &&
      (!in_i.last || slot_free_i[BankWidth'(cell_i)]);
  assign ready_more = (!more_new_cell || cell_valid_i) &&
      (!(beat_q[0] || in_i.last) || slot_free_i[more_bank]);
  assign in_ready_o = in_i.first ? ready_first : ready_more;
  assign take = in_valid_i && in_ready_o && (!in_i.first || start_ok_i);
  assign cell_take_o = take && new_cell;
  assign slot_push_o = take && push;

  assign map_we_o = take && in_i.first;
  assign map_idx_o = in_i.desc.seq[HOLD_INDEX_WIDTH-1:0];
  assign map_entry_o = '{first_cell: cell_i, replay: REPLAY, desc: in_i.desc};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      beat_q  <= '0;
      beats_q <= '0;
      idx_q   <= '0;
      words_q <= '0;
    end else if (take) begin
      busy_q <= !in_i.last;
      beat_q <= in_i.last ? '0 : beat + 1'b1;
      if (in_i.first) begin
        beats_q <= msg_beats(in_i.desc.len);
        idx_q   <= map_idx_o;
        words_q <= MSG_BEATS_WIDTH'(push);
      end else begin
        words_q <= words_q + MSG_BEATS_WIDTH'(push);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && new_cell) begin
      cell_q <= cell_i;
    end
    if (take && !beat[0]) begin
      half_q <= in_i.data;
    end
  end

  // Link each new cell from the one before it
  gfh_ram_1r1w #(
      .WIDTH(HOLD_CELL_WIDTH),
      .DEPTH(HOLD_CELLS)
  ) u_links (
      .clk_i  (clk_i),
      .we_i   (take && new_cell && !in_i.first),
      .waddr_i(cell_q),
      .wdata_i(cell_i),
      .re_i   (link_re_i),
      .raddr_i(link_raddr_i),
      .rdata_o(link_rdata_o)
  );

  assign busy_o  = busy_q;
  assign idx_o   = idx_q;
  assign words_o = words_q;

  // Checks
  `GFH_ASSERT(first_when_idle, in_valid_i |-> (in_i.first == !busy_q))
  `GFH_ASSERT(whole_message, take && !in_i.first |-> (in_i.last == (beat_q == beats_q - 1'b1)))
  `GFH_ASSERT(whole_single, take && in_i.first |-> (in_i.last == (msg_beats(in_i.desc.len
                            ) == MSG_BEATS_WIDTH'(1))))
  `GFH_ASSERT(ready_split, in_valid_i |-> in_ready_o == ((!in_i.first || start_ready_i) &&
              (!new_cell || cell_valid_i) && (!push || slot_free_i[slot_bank_o])))
  `GFH_ASSERT_HANDSHAKE(in_stable, in_valid_i && !in_i.first, in_ready_o, in_i)

endmodule
