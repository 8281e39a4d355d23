#!/bin/bash
# Simulates the RAM views of syn/ram on behavioural macro models against a reference memory.
# Run from the repository root; the build goes to build/ram_views.
set -e
out=build/ram_views
mkdir -p $out
python3 syn/ram/check/macros.py $out/macros.sv
verilator --binary -j 4 -Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS -O1 \
  rtl/common/mh_pkg.sv $out/macros.sv syn/ram/mh_ram_sp.sv syn/ram/mh_ram_1r1w.sv \
  syn/ram/check/check_sp.sv syn/ram/check/check_1r1w.sv syn/ram/check/tb_views.sv \
  --top-module tb_views -Mdir $out/obj > $out/build.log 2>&1 || (tail -30 $out/build.log; exit 1)
$out/obj/Vtb_views +verilator+seed+1 | tee $out/sim.log
grep -q "TEST PASSED" $out/sim.log
