// Capture file writer

class gfh_pcap;

  local int fd;
  int unsigned frames;

  // Open a nanosecond pcap with Ethernet link type
  function bit open(string path);
    fd = $fopen(path, "wb");
    frames = 0;
    if (fd == 0) return 1'b0;
    put32(32'ha1b2_3c4d);
    put16(16'd2);
    put16(16'd4);
    put32(0);
    put32(0);
    put32(65535);
    put32(1);
    return 1'b1;
  endfunction

  local function void put16(int unsigned value);
    for (int i = 0; i < 2; i++) $fwrite(fd, "%c", 8'(value >> (8 * i)));
  endfunction

  local function void put32(int unsigned value);
    for (int i = 0; i < 4; i++) $fwrite(fd, "%c", 8'(value >> (8 * i)));
  endfunction

  // Stamp each frame with its cycle at 600 MHz
  function void write(const ref bytes_t frame, input u64_t cycle);
    u64_t nanoseconds = cycle * 5 / 3;
    if (fd == 0) return;
    put32(32'(nanoseconds / 1_000_000_000));
    put32(32'(nanoseconds % 1_000_000_000));
    put32(frame.size());
    put32(frame.size());
    foreach (frame[i]) $fwrite(fd, "%c", frame[i]);
    frames++;
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

endclass
