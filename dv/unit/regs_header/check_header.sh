#!/usr/bin/env bash
# Compile sd_regs.h and compare each constant with rtl/include/sd_regs.vh.
# usage: check_header.sh OUTDIR
set -euo pipefail
name=unit-regs-header
out=${1:?usage: check_header.sh OUTDIR}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$out"
src=$out/header_check.c

# Verilog constants as "NAME VALUE", with C literals
constants() {
  sed -n -E "s/^[[:space:]]*localparam[^=]*[[:space:]]([A-Z][A-Z0-9_]*)[[:space:]]*=[[:space:]]*([^;]+);.*/\1 \2/p" "$1" |
    sed -E "s/ [0-9]*'[hH]/ 0x/; s/ [0-9]*'[dD]/ /; s/ [0-9]*'[bB]/ 0b/"
}

# Every register constant must be in the header. Block sizes are compared
# only where the header repeats them.
{
  echo '#include <stdio.h>'
  echo '#include "sd_regs.h"'
  echo 'static int failures, checked;'
  echo 'static void check(const char *what, unsigned long long header, unsigned long long include) {'
  echo '  checked++;'
  echo '  if (header != include) { failures++; printf("mismatch %s: header 0x%llx, include 0x%llx\n", what, header, include); }'
  echo '}'
  echo 'int main(void) {'
  echo '  unsigned n;'
  constants "$root/rtl/include/sd_regs.vh" | while read -r const value; do
    echo "  check(\"$const\", (unsigned long long)($const), ${value//_/}ull);"
  done
  constants "$root/rtl/include/sd_params.vh" | while read -r const value; do
    echo "#ifdef $const"
    echo "  check(\"$const\", (unsigned long long)($const), ${value//_/}ull);"
    echo "#endif"
  done
  echo '  for (n = 0; n < SD_NUM_COUNTERS; n++) {'
  echo '    check("SD_REG_CNT_LO", SD_REG_CNT_LO(n), SD_REG_CNT_BASE + 8u * n);'
  echo '    check("SD_REG_CNT_HI", SD_REG_CNT_HI(n), SD_REG_CNT_BASE + 8u * n + 4u);'
  echo '  }'
  echo '  if (failures || checked < 60) {'
  echo "    printf(\"SD_TEST_RESULT: FAIL $name %d of %d constants differ\\n\", failures, checked);"
  echo '    return 1;'
  echo '  }'
  echo "  printf(\"%d constants agree\\nSD_TEST_RESULT: PASS $name\\n\", checked);"
  echo '  return 0;'
  echo '}'
} >"$src"

if ! gcc -std=c99 -pedantic -Wall -Wextra -Werror -I"$root" -o "$out/header_check" "$src"; then
  echo "SD_TEST_RESULT: FAIL $name sd_regs.h does not compile"
  exit 1
fi
"$out/header_check"
