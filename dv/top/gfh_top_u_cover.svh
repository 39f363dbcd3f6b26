// Cover points of the build U testbench

covergroup record_cover with function sample (
    record_e kind, msg_flags_t flags, logic commit, int length, source_e source, int pair
);
  kind_point: coverpoint kind {
    bins message = {REC_MESSAGE};
    bins commit = {REC_COMMIT};
    bins retract = {REC_RETRACT};
    bins loss = {REC_LOSS};
    bins session = {REC_SESSION};
    bins end_of_session = {REC_END_OF_SESSION};
  }
  speculative_point: coverpoint flags.speculative;
  stored_point: coverpoint flags.stored;
  replayed_point: coverpoint flags.replayed;
  aborted_point: coverpoint flags.aborted;
  commit_point: coverpoint commit;
  source_point: coverpoint source {
    bins line_a = {SRC_LINE_A}; bins line_b = {SRC_LINE_B}; bins replay = {SRC_REPLAY};
  }
  length_point: coverpoint length {
    bins tiny = {[1 : 7]};
    bins eight = {8};
    bins one_beat = {[9 : 16]};
    bins short_message = {[17 : 64]};
    bins mid_size = {[65 : 512]};
    bins long_message = {[513 : 1450]};
  }
  // LOSS carries no source, and only line datagrams run speculatively or start and end a
  // session, so a kind and source pair (kind times four plus source) has only these bins
  kind_source: coverpoint pair {
    bins message_line_a = {0};
    bins message_line_b = {1};
    bins message_replay = {2};
    bins commit_line_a = {4};
    bins commit_line_b = {5};
    bins retract_line_a = {8};
    bins retract_line_b = {9};
    bins session_line_a = {16};
    bins session_line_b = {17};
    bins end_of_session_line_a = {20};
    bins end_of_session_line_b = {21};
  }
  // The block sends every commit as a COMMIT record of its own, which the specification allows,
  // so a commit riding on a speculative message never occurs. The bin stays in the data as
  // ignored, so that a design that starts to ride commits shows up in the report.
  speculative_commit: coverpoint {flags.speculative, commit} {
    bins plain = {2'b00};
    bins commit_record = {2'b01};
    bins speculative = {2'b10};
    ignore_bins riding = {2'b11};
  }
endgroup

covergroup frame_cover with function sample (
    source_e source,
    bit with_tag,
    int option_words,
    int offset_lane,
    bit fcs_error,
    bit checksum_error,
    bit framing_error,
    bit dropped,
    bit corrupt,
    dgram_kind_e kind
);
  source_point: coverpoint source {
    bins line_a = {SRC_LINE_A}; bins line_b = {SRC_LINE_B}; bins replay = {SRC_REPLAY};
  }
  tagged_point: coverpoint with_tag;
  options_point: coverpoint option_words {
    bins none = {0}; bins odd = {1, 3, 5, 7, 9}; bins even = {2, 4, 6, 8}; bins most = {10};
  }
  lane_point: coverpoint offset_lane {bins lane[] = {2, 6};}
  fcs_point: coverpoint fcs_error;
  checksum_point: coverpoint checksum_error;
  framing_point: coverpoint framing_error;
  dropped_point: coverpoint dropped;
  corrupt_point: coverpoint corrupt;
  kind_point: coverpoint kind {
    bins data = {DG_DATA}; bins heartbeat = {DG_HEARTBEAT}; bins end_of_session = {DG_END};
  }
  // The lane follows from the tag and the parity of the option words, so it is not crossed
  offset_cross: cross tagged_point, options_point;
  fault_cross: cross source_point, fcs_point, checksum_point;
endgroup

covergroup message_end_cover with function sample (source_e source, int end_lane);
  source_point: coverpoint source {
    bins line_a = {SRC_LINE_A}; bins line_b = {SRC_LINE_B}; bins replay = {SRC_REPLAY};
  }
  end_point: coverpoint end_lane {bins lane[] = {[0 : 7]};}
  end_cross: cross source_point, end_point;
endgroup

covergroup request_cover with function sample (int server, int count);
  server_point: coverpoint server {bins server[] = {[0 : 3]};}
  count_point: coverpoint count {
    bins one = {1}; bins few = {[2 : 99]}; bins many = {[100 : 511]}; bins burst = {512};
  }
endgroup

record_cover record_coverage = new();
frame_cover frame_coverage = new();
message_end_cover message_end_coverage = new();
request_cover request_coverage = new();

function automatic void sample_record(gfh_record record);
  record_coverage.sample(record.user.kind, record.user.flags, record.user.commit,
                         record.bytes().size(), record.user.source,
                         int'(record.user.kind) * 4 + int'(record.user.source));
endfunction

function automatic void sample_frame(gfh_frame frame);
  if (frame.dgram == null) return;
  foreach (frame.dgram.messages[i])
  message_end_coverage.sample(frame.source,
                              (frame.payload_offset + frame.dgram.message_offset[i]
                                               + frame.dgram.messages[i].data.size() - 1) % 8);
  frame_coverage.sample(frame.source, frame.path.vlan >= 0, frame.path.option_words,
                        frame.payload_offset % 8, frame.fcs_error, frame.checksum_error,
                        frame.framing_error, frame.dropped, frame.corrupt, frame.dgram.kind);
endfunction

function automatic void sample_request(gfh_request_t entry);
  request_coverage.sample(entry.server, entry.count);
endfunction

// Coverage itself is read from the simulator data file
int unsigned records_sampled = 0;
function automatic void report_coverage();
  $display("coverage: %0d records, %0d requests sampled", records.size(), farm.log.size());
endfunction
