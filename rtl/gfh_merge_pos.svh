// Merge position tests

function automatic logic pos_at(seq_pos_t pos);
  return !pos.below && !pos.above && (pos.offset == '0);
endfunction

function automatic logic pos_before(seq_pos_t pos);
  return pos.below || (!pos.above && pos.offset[SEQ_OFFSET_WIDTH-1]);
endfunction

// The window starts at the first sequence a retract could move next back to
function automatic logic pos_in_window(seq_pos_t pos, logic [HOLD_INDEX_WIDTH:0] span);
  logic [SEQ_OFFSET_WIDTH:0] reach;
  reach = {1'b0, pos.offset} + (SEQ_OFFSET_WIDTH + 1)'(span);
  return !pos.below && !pos.above && !pos.offset[SEQ_OFFSET_WIDTH-1] &&
      (reach < (SEQ_OFFSET_WIDTH + 1)'(HOLD_WINDOW));
endfunction
