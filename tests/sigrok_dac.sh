#!/usr/bin/env bash
# Decodes the DAC pins of a VCD with sigrok-cli's SPI decoder (SYNC as active
# low chip select, SPI mode 1, 16-bit words, MSB first) and compares the words
# with the model's expected list, one hex word per line.
set -euo pipefail

if (($# != 2)); then
  echo "usage: $0 DAC_VCD EXPECTED_WORDS" >&2
  exit 2
fi
vcd=$1
expected=$2
fail() {
  echo "FAIL sigrok_dac: $*"
  exit 1
}
command -v sigrok-cli >/dev/null || fail "sigrok-cli not found"
[[ -s $vcd ]] || fail "no VCD at $vcd"
[[ -f $expected ]] || fail "no expected words at $expected"

decoder=spi:clk=dac_sck_o:mosi=dac_sdo_o:cs=dac_sync_no:cs_polarity=active-low
decoder+=:cpol=0:cpha=1:wordsize=16:bitorder=msb-first
errors=$(mktemp)
trap 'rm -f "$errors"' EXIT
# sigrok-cli exits 0 on a channel it cannot find, so anything on stderr fails.
decoded=$(sigrok-cli -I vcd -i "$vcd" -P "$decoder" -A spi=mosi-data 2>"$errors") ||
  fail "sigrok-cli failed: $(head -c 300 "$errors")"
[[ ! -s $errors ]] || fail "sigrok-cli: $(head -c 300 "$errors")"

got=()
while read -r line; do
  [[ -z $line ]] && continue
  [[ $line =~ ^spi-1:\ ([0-9A-Fa-f]+)$ ]] || fail "unparsed decoder line: $line"
  got+=("$((16#${BASH_REMATCH[1]}))")
done <<<"$decoded"
want=()
while read -r line; do
  line=${line#0x}
  [[ -z $line ]] && continue
  [[ $line =~ ^[0-9A-Fa-f]+$ ]] || fail "unparsed expected word: $line"
  want+=("$((16#$line))")
done <"$expected"

((${#want[@]} > 0)) || fail "the model expects no DAC word"
((${#got[@]} == ${#want[@]})) || fail "decoded ${#got[@]} words, the model expects ${#want[@]}"
for i in "${!want[@]}"; do
  ((got[i] == want[i])) || fail "$(printf 'word %d: decoded 0x%04X, expected 0x%04X' \
    "$i" "${got[i]}" "${want[i]}")"
done
echo "PASS sigrok_dac: ${#want[@]} words"
