#!/usr/bin/env bash
# Request capture check with tshark

set -u
dir=${1:-build/test}
passed=0
failed=0
for capture in "$dir"/requests_*.pcap; do
  [ -e "$capture" ] || continue
  log=${capture%.pcap}.txt
  if [ ! -e "$log" ]; then
    echo "FAIL  $capture has no request log"
    failed=$((failed + 1))
    continue
  fi

  # Decode every request as MoldUDP64 on the four server ports
  decoded=$(tshark -r "$capture" -o ip.check_checksum:TRUE -o udp.check_checksum:TRUE \
    -d udp.port==30000,moldudp64 -d udp.port==30001,moldudp64 \
    -d udp.port==30002,moldudp64 -d udp.port==30003,moldudp64 \
    -T fields -E separator=' ' -e ip.dst -e udp.dstport -e moldudp64.session \
    -e moldudp64.sequence -e moldudp64.count -e ip.checksum.status -e udp.checksum.status \
    2>/dev/null)
  expected=$(grep -v '^invalid' "$log" | while read -r ip port session first count; do
    printf '%d.%d.%d.%d %s %s %s %s 1 1\n' $((ip >> 24 & 255)) $((ip >> 16 & 255)) \
      $((ip >> 8 & 255)) $((ip & 255)) "$port" "$session" "$first" "$count"
  done)
  if [ "$(grep -c '^invalid' "$log")" -eq 0 ] && [ "$decoded" == "$expected" ]; then
    echo "pass  $capture ($(printf '%s\n' "$decoded" | grep -c .) requests)"
    passed=$((passed + 1))
  else
    echo "FAIL  $capture"
    diff <(printf '%s\n' "$expected") <(printf '%s\n' "$decoded") | head -5 | sed 's/^/      /'
    failed=$((failed + 1))
  fi
done
echo "decode_requests: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
