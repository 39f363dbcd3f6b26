// Testbench models and frame codec

package gfh_tb_pkg;

  import gfh_pkg::*;

  typedef byte unsigned bytes_t[$];
  typedef longint unsigned u64_t;

  localparam int unsigned ETH_HEADER_BYTES = 14;
  localparam int unsigned VLAN_TAG_BYTES = 4;
  localparam int unsigned IPV4_HEADER_BYTES = 20;
  localparam int unsigned UDP_HEADER_BYTES = 8;
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned REQUEST_BYTES = 20;
  localparam int unsigned IDLE_CYCLES_BETWEEN_FRAMES = 3;

  `include "gfh_random.svh"
  `include "gfh_frame.svh"
  `include "gfh_pcap.svh"
  `include "gfh_publisher.svh"
  `include "gfh_line_model.svh"
  `include "gfh_replay_server.svh"

endpackage
