[tasks]
control
marks
stored0
stored1
stored2
stored3
stored4
stored5
stored6
stored7
stored8
stored9
stored10
stored11
stored12
stored13
stored14
stored15
stored16
stored17
stored18
stored19
stored20
stored21
stored22
stored23
stored24
stored25
stored26
stored27
stored28
stored29
stored30
stored31

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
# The control task proves the level, drops and pointers. The marks are proven
# in two parts, as one claim did not close: each stored task proves that one
# group of eight bank positions holds the marks of its positions, and the marks
# task proves the reads with that assumed for every position.
control: read_slang -DFORMAL -DFV_CONTROL -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
marks: read_slang -DFORMAL -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored0: read_slang -DFORMAL -DFV_STORED=0 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored1: read_slang -DFORMAL -DFV_STORED=1 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored2: read_slang -DFORMAL -DFV_STORED=2 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored3: read_slang -DFORMAL -DFV_STORED=3 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored4: read_slang -DFORMAL -DFV_STORED=4 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored5: read_slang -DFORMAL -DFV_STORED=5 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored6: read_slang -DFORMAL -DFV_STORED=6 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored7: read_slang -DFORMAL -DFV_STORED=7 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored8: read_slang -DFORMAL -DFV_STORED=8 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored9: read_slang -DFORMAL -DFV_STORED=9 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored10: read_slang -DFORMAL -DFV_STORED=10 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored11: read_slang -DFORMAL -DFV_STORED=11 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored12: read_slang -DFORMAL -DFV_STORED=12 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored13: read_slang -DFORMAL -DFV_STORED=13 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored14: read_slang -DFORMAL -DFV_STORED=14 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored15: read_slang -DFORMAL -DFV_STORED=15 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored16: read_slang -DFORMAL -DFV_STORED=16 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored17: read_slang -DFORMAL -DFV_STORED=17 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored18: read_slang -DFORMAL -DFV_STORED=18 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored19: read_slang -DFORMAL -DFV_STORED=19 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored20: read_slang -DFORMAL -DFV_STORED=20 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored21: read_slang -DFORMAL -DFV_STORED=21 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored22: read_slang -DFORMAL -DFV_STORED=22 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored23: read_slang -DFORMAL -DFV_STORED=23 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored24: read_slang -DFORMAL -DFV_STORED=24 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored25: read_slang -DFORMAL -DFV_STORED=25 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored26: read_slang -DFORMAL -DFV_STORED=26 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored27: read_slang -DFORMAL -DFV_STORED=27 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored28: read_slang -DFORMAL -DFV_STORED=28 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored29: read_slang -DFORMAL -DFV_STORED=29 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored30: read_slang -DFORMAL -DFV_STORED=30 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
stored31: read_slang -DFORMAL -DFV_STORED=31 -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
prep -top fv_evfifo
# Mapping the bank RAMs to flops here, before the prover's own flow, keeps
# the harness's reads of single words as plain wires. The RAMs stay whole.
memory_map
opt -full

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/lat/gz_lat_pkg.sv ../../../rtl/lat/gz_lat_pkg.sv
rtl/common/gz_rf_1r1w.sv ../../../rtl/common/gz_rf_1r1w.sv
rtl/macros/fakeregfile_64x64.sv ../../../rtl/macros/fakeregfile_64x64.sv
rtl/lat/gz_lat_evfifo.sv ../../../rtl/lat/gz_lat_evfifo.sv
dv/lat/formal/fv_evfifo.sv fv_evfifo.sv
