// Sequence tracker reference model

`ifndef GFH_SEQ_MODEL_SVH
`define GFH_SEQ_MODEL_SVH

class gfh_seq_model;

  typedef longint unsigned seq_u;

  typedef struct {
    seq_u        first;
    seq_u        last;
    int unsigned detected;
    bit          speculative;
    bit          immediate;
    bit          requested;
  } gap_s;

  typedef struct {
    seq_u first;
    seq_u last;
  } range_s;

  // The one frame in the block with unresolved claims
  typedef struct {
    bit   valid;
    int   line;
    int   frame;
    seq_u low;
    seq_u head;
    bit   has_top;
    seq_u fills[$];
  } open_s;

  int unsigned capacity;
  seq_u        head;
  seq_u        next;
  gap_s        gaps     [$];
  open_s       open;
  int unsigned opened;
  int unsigned merged;
  int unsigned refused;
  // Highest sequence each line has shown, a bound on what the unit remembers
  seq_u        seen     [2];
  bit          hurry;

  function new(int unsigned entries = 32);
    capacity = entries;
    reset();
  endfunction

  function void reset();
    head = 0;
    next = 0;
    gaps.delete();
    close();
    opened  = 0;
    merged  = 0;
    refused = 0;
    seen    = '{0, 0};
    hurry   = 0;
  endfunction

  function void saw(int port, seq_u seq);
    if (port < 2 && seq > seen[port]) seen[port] = seq;
  endfunction

  function void close();
    open.valid = 0;
    open.line = 0;
    open.frame = 0;
    open.low = 0;
    open.head = 0;
    open.has_top = 0;
    open.fills.delete();
  endfunction

  // Queries
  // The unit looks up its entries only inside two aligned blocks of 4,096 from the block of next
  function bit in_window(seq_u seq);
    return (seq >> 12) == (next >> 12) || (seq >> 12) == (next >> 12) + 1;
  endfunction

  function bit listed(seq_u seq, output int index);
    foreach (gaps[i]) begin
      if (gaps[i].first <= seq && seq <= gaps[i].last) begin
        index = i;
        return 1;
      end
    end
    index = -1;
    return 0;
  endfunction

  // A stream waits at or above the open frame's lowest claim, and a message of an unresolved
  // frame waits while another frame is open
  function bit pending(int port, seq_u seq, bit speculative);
    return open.valid && open.line != port && (seq >= open.low || speculative);
  endfunction

  // Every sequence from seq to last is below head, listed nowhere and claimed by no open frame
  function bit committed(seq_u seq, seq_u last);
    if (last >= head) return 0;
    foreach (gaps[i]) begin
      if (gaps[i].first <= last && gaps[i].last >= seq) return 0;
    end
    if (open.valid && last >= open.low) return 0;
    return 1;
  endfunction

  function void claim(int port, seq_u seq, bit speculative, bit top, int frame, seq_u head_before);
    if (speculative) begin
      if (!open.valid) begin
        open.valid = 1;
        open.line  = port;
        open.frame = frame;
        open.low   = seq;
        open.head  = head_before;
      end else if (seq < open.low) begin
        open.low = seq;
      end
      if (top) open.has_top = 1;
      else open.fills.push_back(seq);
    end else if (open.valid && seq + 1 > open.head) begin
      // A claim by another source keeps head above it if the open frame fails
      open.head = seq + 1;
    end
  endfunction

  // List a range, merging with every entry it overlaps or touches; a full table merges it with
  // the nearest entry, the lower one on a tie. A merged entry keeps the age of the oldest entry
  // it joins and is offered again whole. A range listed above a requested entry that it only
  // touches gets an entry of its own.
  function void insert(seq_u first, seq_u last, int unsigned stamp, bit speculative,
                       bit append = 0, bit immediate = 0);
    gap_s entry;
    int   position;
    int   best;
    seq_u distance;
    seq_u best_distance;
    bit   touched = 0;
    opened++;
    entry = '{
        first: first,
        last: last,
        detected: stamp,
        speculative: speculative,
        immediate: immediate,
        requested: 0
    };
    for (int i = gaps.size() - 1; i >= 0; i--) begin
      if (append && gaps[i].requested && gaps[i].last + 1 == first && i == gaps.size() - 1 &&
          gaps.size() < capacity) begin
        continue;
      end
      if (gaps[i].first <= last + 1 && first <= gaps[i].last + 1) begin
        // The merged entry keeps the age of the oldest entry it joins
        if (!touched || gaps[i].detected < entry.detected) entry.detected = gaps[i].detected;
        if (gaps[i].first < entry.first) entry.first = gaps[i].first;
        if (gaps[i].last > entry.last) entry.last = gaps[i].last;
        entry.speculative |= gaps[i].speculative;
        entry.immediate |= gaps[i].immediate;
        gaps.delete(i);
        touched = 1;
      end
    end
    if (touched || gaps.size() < capacity) begin
      position = gaps.size();
      foreach (gaps[i]) begin
        if (gaps[i].first > entry.last) begin
          position = i;
          break;
        end
      end
      gaps.insert(position, entry);
      return;
    end
    merged++;
    best = 0;
    best_distance = '1;
    foreach (gaps[i]) begin
      distance = gaps[i].last < first ? first - gaps[i].last : gaps[i].first - last;
      if (distance < best_distance) begin
        best_distance = distance;
        best = i;
      end
    end
    if (first < gaps[best].first) gaps[best].first = first;
    if (last > gaps[best].last) gaps[best].last = last;
    gaps[best].speculative |= speculative;
    gaps[best].immediate |= immediate;
    gaps[best].requested = 0;
  endfunction

  // Whether a fill falls inside an entry of a full table, away from both ends
  function bit splits_full(int index, seq_u seq);
    return gaps.size() == capacity && gaps[index].first != seq && gaps[index].last != seq;
  endfunction

  // Remove one filled sequence from its entry
  function void fill(int index, seq_u seq);
    gap_s upper;
    if (gaps[index].first == seq && gaps[index].last == seq) begin
      gaps.delete(index);
    end else if (gaps[index].first == seq) begin
      gaps[index].first = seq + 1;
    end else if (gaps[index].last == seq) begin
      gaps[index].last = seq - 1;
    end else begin
      upper = gaps[index];
      upper.first = seq + 1;
      gaps[index].last = seq - 1;
      gaps.insert(index + 1, upper);
    end
  endfunction

  function void trim_below(seq_u bound);
    for (int i = gaps.size() - 1; i >= 0; i--) begin
      if (gaps[i].last < bound) gaps.delete(i);
      else if (gaps[i].first < bound) gaps[i].first = bound;
    end
  endfunction

  function void trim_above(seq_u bound);
    for (int i = gaps.size() - 1; i >= 0; i--) begin
      if (gaps[i].first >= bound) gaps.delete(i);
      else if (gaps[i].last >= bound) gaps[i].last = bound - 1;
    end
  endfunction

  // Operations
  function class_e message(int port, seq_u seq, seq_u last, bit speculative, int frame,
                           int unsigned stamp, output bit range_committed);
    int   index;
    seq_u head_before = head;
    range_committed = 0;
    if (pending(port, seq, speculative)) return CLS_PENDING;
    saw(port, seq);
    if (seq < next) begin
      range_committed = committed(seq, last);
      return CLS_DUPLICATE;
    end
    if (port != 2 && seq == head) begin
      head = seq + 1;
      claim(port, seq, speculative, 1, frame, head_before);
      return CLS_NEW;
    end
    if (port != 2 && seq > head) begin
      insert(head, seq - 1, stamp, speculative, 1);
      head = seq + 1;
      claim(port, seq, speculative, 1, frame, head_before);
      return CLS_AHEAD;
    end
    if (seq >= head) return CLS_ABOVE;
    if (seq < head && in_window(seq) && listed(seq, index)) begin
      // Drop the copy unclaimed, so the sequence stays listed
      if (splits_full(index, seq)) begin
        refused++;
        return CLS_REFUSED;
      end
      fill(index, seq);
      claim(port, seq, speculative && port != 2, 0, frame, head_before);
      return CLS_FILL;
    end
    range_committed = committed(seq, last);
    return CLS_DUPLICATE;
  endfunction

  // A heartbeat or end of session above head lists the gap below it and moves head to it
  function class_e heartbeat(int port, seq_u seq, bit speculative, int frame, int unsigned stamp);
    seq_u head_before = head;
    if (pending(port, seq, speculative)) return CLS_PENDING;
    saw(port, seq);
    if (seq <= head) return CLS_DUPLICATE;
    insert(head, seq - 1, stamp, speculative, 1);
    head = seq;
    claim(port, seq, speculative, 1, frame, head_before);
    return CLS_AHEAD;
  endfunction

  function void resolve(int line, bit ok, int unsigned stamp);
    if (!open.valid || open.line != line) return;
    if (ok) begin
      foreach (gaps[i]) gaps[i].speculative = 0;
    end else begin
      foreach (open.fills[i]) insert(open.fills[i], open.fills[i], stamp, 0);
      if (open.has_top) begin
        head = open.head;
        trim_above(head);
      end
      foreach (gaps[i]) gaps[i].speculative = 0;
    end
    close();
  endfunction

  function void init(seq_u first, seq_u live_head);
    gap_s entry;
    gaps.delete();
    close();
    seen = '{0, 0};
    head = live_head;
    next = first;
    if (first < live_head) begin
      entry = '{
          first: first,
          last: live_head - 1,
          detected: 0,
          speculative: 0,
          immediate: 1,
          requested: 0
      };
      gaps.push_back(entry);
    end
  endfunction

  function void advance(seq_u bound);
    next = bound;
    trim_below(bound);
  endfunction

  // Recovery side: an entry inside the request window may be offered once it has waited, or at
  // once when marked so
  function bit offerable(int index, int unsigned now, int unsigned gap_wait);
    return entry_offerable(gaps[index], now, gap_wait);
  endfunction

  function bit entry_offerable(gap_s gap, int unsigned now, int unsigned gap_wait);
    return !gap.requested && !gap.speculative && gap.first < next + seq_u'(HOLD_WINDOW) &&
        (gap.immediate || hurry || now - gap.detected >= gap_wait ||
         (seen[0] > gap.last && seen[1] > gap.last));
  endfunction

  function bit mark(seq_u first, seq_u last);
    foreach (gaps[i]) begin
      if (gaps[i].first == first && gaps[i].last == last) begin
        gaps[i].requested = 1;
        return 1;
      end
    end
    return 0;
  endfunction

  // Listed parts of a range, lowest first
  function void parts(seq_u first, seq_u last, ref range_s found[$]);
    found.delete();
    foreach (gaps[i]) begin
      if (gaps[i].last < first || gaps[i].first > last) continue;
      found.push_back('{first: gaps[i].first < first ? first : gaps[i].first,
                        last: gaps[i].last > last ? last : gaps[i].last});
    end
  endfunction

  function string show();
    string text;
    text = $sformatf("head %0d gaps", head);
    foreach (gaps[i]) text = {text, $sformatf(" [%0d,%0d]", gaps[i].first, gaps[i].last)};
    return text;
  endfunction

endclass

`endif
