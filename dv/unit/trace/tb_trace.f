+incdir+rtl

rtl/gz_pkg.sv
rtl/common/gz_fifo.sv
rtl/gz_trace_intake.sv
rtl/gz_trace.sv

dv/unit/trace/tb_trace.sv
