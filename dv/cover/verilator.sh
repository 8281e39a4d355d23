#!/bin/sh
# the bind modules import the design packages, so they are read after the design files
exec verilator dv/cover/cover.vlt "$@" dv/cover/mh_cover_*.sv
