// Catch-up figure from the ports

localparam u64_t CYCLES_PER_US = 600;
localparam u64_t CATCHUP_BOUND_US = 2_770;
localparam u64_t CATCHUP_REGISTER_TOLERANCE = 32;

// Cycle in which the register port took both halves of the last write, which must be CMD
function automatic u64_t last_command_accepted();
  if (csr.done.size() == 0 || !csr.done[$].write || csr.done[$].address != REG_CMD) return '1;
  return csr.done[$].accepted;
endfunction

// First message cut through after a cycle: a line copy that came from neither hold nor the
// spill ring. Every line message before the switchover is stored, so it is the switchover.
function automatic gfh_record first_cut_through(u64_t after);
  foreach (records[i])
  if (records[i].user.kind == REC_MESSAGE && records[i].valid_cycles[0] > after
        && records[i].user.source != SRC_REPLAY && !records[i].user.flags.stored)
    return records[i];
  return null;
endfunction

// Measure the catch-up from the JOIN write to the first record cut through, then check that
// LIVE_SINCE less JOIN_TIME agrees with that figure
task automatic check_catchup(u64_t join_accepted);
  logic [31:0] join_low, join_high, live_low, live_high;
  gfh_record cut;
  u64_t figure, join_time, live_time, register_figure, difference;
  cut = first_cut_through(join_accepted);
  check(join_accepted != '1, "the JOIN write was taken on the register port");
  check(cut != null, "a message was cut through after the join");
  figure = cut.valid_cycles[0] - join_accepted;
  $display("catch-up at the ports: JOIN taken at %0d, %s valid at %0d, %0d cycles (%0d us), bound %0d us",
           join_accepted, cut.describe(), cut.valid_cycles[0], figure, figure / CYCLES_PER_US,
           CATCHUP_BOUND_US);
  check(figure <= CATCHUP_BOUND_US * CYCLES_PER_US, $sformatf(
        "catch-up within %0d us (%0d us)", CATCHUP_BOUND_US, figure / CYCLES_PER_US));

  // Registers
  counter_read(REG_JOIN_TIME_LO, join_low);
  counter_read(REG_JOIN_TIME_LO + 4, join_high);
  counter_read(REG_LIVE_SINCE_LO, live_low);
  counter_read(REG_LIVE_SINCE_LO + 4, live_high);
  join_time = {join_high, join_low};
  live_time = {live_high, live_low};
  register_figure = live_time > join_time ? live_time - join_time : '1;
  difference = register_figure > figure ? register_figure - figure : figure - register_figure;
  $display("catch-up in the registers: JOIN_TIME %0d, LIVE_SINCE %0d, %0d cycles",
           join_time - TIME_BASE, live_time - TIME_BASE, register_figure);
  check(difference <= CATCHUP_REGISTER_TOLERANCE, $sformatf(
        "LIVE_SINCE less JOIN_TIME (%0d cycles) within %0d cycles of the port figure",
        register_figure, CATCHUP_REGISTER_TOLERANCE));
endtask
