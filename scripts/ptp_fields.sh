#!/bin/bash
# Decodes the PTP fields of every frame in a pcap file with tshark, one line a
# frame: number, capture seconds and nanoseconds, messageType, versionPTP,
# twoStepFlag, domainNumber, sequenceId, originTimestamp seconds and
# nanoseconds, correctionField in 2^-16 ns, UDP checksum. An absent field
# reads -1. Any failure of the decode exits nonzero.
# Usage: ptp_fields.sh PCAP OUT
set -euo pipefail
pcap=$1 out=$2
rm -f "$out"

command -v tshark > /dev/null || { echo "ptp_fields: tshark is not installed" >&2; exit 2; }
[ -s "$pcap" ] || { echo "ptp_fields: no capture $pcap" >&2; exit 2; }

raw=$(mktemp)
trap 'rm -f "$raw"' EXIT
tshark -n -r "$pcap" -T fields -E separator=/t -E occurrence=f \
  -e frame.number -e frame.time_epoch -e ptp.v2.messagetype \
  -e ptp.v2.versionptp -e ptp.v2.flags.twostep -e ptp.v2.domainnumber \
  -e ptp.v2.sequenceid -e ptp.v2.sdr.origintimestamp.seconds \
  -e ptp.v2.sdr.origintimestamp.nanoseconds -e ptp.v2.correction.ns \
  -e ptp.v2.correction.subns -e udp.checksum > "$raw" 2> "$raw.err" || {
  cat "$raw.err" >&2; rm -f "$raw.err"; echo "ptp_fields: tshark failed" >&2; exit 3
}
rm -f "$raw.err"

# correctionField is split by tshark into whole nanoseconds and a fraction
awk -F'\t' '
  function number(text) {
    if (text == "") return -1
    if (text == "True") return 1
    if (text == "False") return 0
    if (text ~ /^0x[0-9a-fA-F]+$/) {
      value = 0
      for (i = 3; i <= length(text); i++)
        value = value * 16 + index("0123456789abcdef", tolower(substr(text, i, 1))) - 1
      return value
    }
    if (text !~ /^-?[0-9]+$/) { bad = 1; return -1 }
    return text
  }
  NF != 12 || $1 !~ /^[0-9]+$/ || $2 !~ /^[0-9]+\.[0-9]+$/ {
    print "ptp_fields: unparsed line " NR ": " $0 > "/dev/stderr"; failed = 1; next
  }
  {
    bad = 0
    split($2, stamp, ".")
    nanoseconds = substr(stamp[2] "000000000", 1, 9)
    if ($10 == "") correction = -1
    else {
      if ($11 !~ /^-?[0-9.eE+-]+$/) bad = 1
      correction = sprintf("%.0f", number($10) * 65536 + int($11 * 65536 + 0.5))
    }
    line = sprintf("%s %s %d %s %s %s %s %s %s %s %s %s", $1, stamp[1], nanoseconds,
                   number($3), number($4), number($5), number($6), number($7),
                   number($8), number($9), correction, number($12))
    if (bad) { print "ptp_fields: unparsed field in line " NR ": " $0 > "/dev/stderr"; failed = 1; next }
    print line
    frames++
  }
  END {
    if (failed) exit 4
    if (frames == 0) { print "ptp_fields: no frames decoded" > "/dev/stderr"; exit 4 }
  }
' "$raw" > "$out.tmp" || { rm -f "$out.tmp"; exit 4; }
mv "$out.tmp" "$out"
