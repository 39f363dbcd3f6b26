// Line model

typedef struct {
  int loss;
  int duplicate;
  int reorder;
  int fcs;
  int checksum;
  int overrun;
  int corrupt_seq;
  int header_checksum;
  int foreign;
} gfh_impairments_t;

class gfh_line_model;

  source_e          source;
  gfh_path_t        path;
  gfh_random        rng;
  gfh_impairments_t per_mille;
  int               skew;
  bit               down;
  local gfh_frame   held;

  function new(source_e source, gfh_path_t path, u64_t seed);
    this.source = source;
    this.path = path;
    rng = new(seed);
    per_mille = '{default: 0};
    skew = 0;
    down = 1'b0;
    held = null;
  endfunction

  // A zero length prefix is a framing error
  static function bit has_empty(gfh_datagram dgram);
    foreach (dgram.messages[i]) if (dgram.messages[i].data.size() == 0) return 1'b1;
    return 1'b0;
  endfunction

  // Build one frame of a datagram with the given faults
  function gfh_frame frame(gfh_datagram dgram, u64_t at, bit fcs_error = 0, bit checksum_error = 0,
                           int overrun = 0, bit corrupt_seq = 0, bit bad_header = 0,
                           bit foreign = 0, bit corrupt_session = 0);
    gfh_frame result = new();
    gfh_path_t frame_path = path;
    bytes_t payload;
    result.source = source;
    result.dgram = dgram;
    dgram.overrun = overrun;
    payload = dgram.encode();
    dgram.overrun = 0;
    if (foreign) frame_path.dst_port = path.dst_port + 1;
    result.path = frame_path;
    result.bytes =
        build_udp_frame(frame_path, payload, bad_header, checksum_error, result.payload_offset);
    result.not_before = at + u64_t'(skew);
    result.fcs_error = fcs_error;
    result.checksum_error = checksum_error;
    result.framing_error = (overrun != 0 || has_empty(dgram)) && !fcs_error && !checksum_error;
    result.dropped = bad_header || foreign;
    result.wire_seq = dgram.seq;

    // Flip sequence bit 40 after the checksum, as a bit error on the wire would
    if (corrupt_seq) begin
      result.bytes[result.payload_offset+12] ^= 8'h01;
      result.fcs_error = 1'b1;
      result.checksum_error = 1'b1;
      result.corrupt = 1'b1;
      result.wire_seq = dgram.seq ^ (u64_t'(1) << 40);
    end

    // Flip a session bit the same way
    if (corrupt_session) begin
      result.bytes[result.payload_offset] ^= 8'h02;
      result.fcs_error = 1'b1;
      result.checksum_error = 1'b1;
      result.corrupt = 1'b1;
      result.note = "corrupt session";
    end
    return result;
  endfunction

  // Frame whose sequence field is hit on the wire after the checksums, so it fails its FCS
  function gfh_frame frame_with_seq(gfh_datagram dgram, u64_t at, u64_t wire_seq);
    gfh_frame result = frame(dgram, at, 1);
    set_bytes(result.bytes, result.payload_offset + 10, wire_seq, 8);
    result.checksum_error = 1'b1;
    result.corrupt = 1'b1;
    result.wire_seq = wire_seq;
    result.note = $sformatf("sequence field hit to %0d", wire_seq);
    return result;
  endfunction

  // Send a datagram with random faults; the caller queues what comes back
  function void send(gfh_datagram dgram, u64_t at, ref gfh_frame out[$]);
    gfh_frame current;
    if (down) return;
    if (rng.chance_per_mille(per_mille.loss)) return;
    current = frame(
        dgram,
        at,
        rng.chance_per_mille(
            per_mille.fcs
        ),
        rng.chance_per_mille(
            per_mille.checksum
        ),
        dgram.kind == DG_DATA && rng.chance_per_mille(
            per_mille.overrun
        ) ? rng.range(
            1, 64
        ) : 0,
        rng.chance_per_mille(
            per_mille.corrupt_seq
        ),
        rng.chance_per_mille(
            per_mille.header_checksum
        ),
        rng.chance_per_mille(
            per_mille.foreign)
    );

    // Hold a frame back to swap it with the next
    if (held != null) begin
      current.not_before = held.not_before;
      out.push_back(current);
      out.push_back(held);
      held = null;
    end else if (rng.chance_per_mille(per_mille.reorder)) begin
      held = current;
      return;
    end else begin
      out.push_back(current);
    end
    if (rng.chance_per_mille(per_mille.duplicate)) out.push_back(frame(dgram, at));
  endfunction

  function void flush(ref gfh_frame out[$]);
    if (held != null) out.push_back(held);
    held = null;
  endfunction

endclass
