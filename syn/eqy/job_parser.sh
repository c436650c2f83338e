#!/bin/sh
# Proves the job parser equal to its form as one module with ABC dprove, from the
# repository root. The gold RTL is taken from the commit given, by default the last
# one that changed the parser before the split.
set -eu

gold_commit=${1:-99e9cfcee3fea9627125c4d7bd7164c084bb80c1}
work=build/eqy/job_parser

rm -rf "$work"
mkdir -p "$work"
git show "$gold_commit:rtl/gdr_job_parser.sv" |
  sed 's/^module gdr_job_parser$/module gdr_job_parser_gold/' > "$work/gold.sv"
sed 's/^module gdr_job_parser$/module gdr_job_parser_gate/' rtl/gdr_job_parser.sv > "$work/gate.sv"
grep -q '^module gdr_job_parser_gold$' "$work/gold.sv"
grep -q '^module gdr_job_parser_gate$' "$work/gate.sv"

cd "$work"
yosys -q -l miter.log "$OLDPWD/syn/eqy/job_parser.ys" > yosys.out 2>&1

status=0
for miter in miter_384_0 miter_96_1; do
  if [ ! -s "$miter.aig" ]; then
    echo "$miter: no miter written"
    status=1
    continue
  fi
  yosys-abc -c "read_aiger $miter.aig; print_stats; dprove -v" > "$miter.dprove.log" 2>&1 || true
  if grep -q 'Networks are equivalent' "$miter.dprove.log"; then
    echo "$miter: equivalent"
  else
    echo "$miter: NOT proved (see $work/$miter.dprove.log)"
    status=1
  fi
done
exit $status
