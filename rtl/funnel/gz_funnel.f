+incdir+rtl

// PACKAGES
rtl/funnel/gz_funnel_pkg.sv

// COMMON
rtl/common/gz_ram_1p.sv
rtl/common/gz_rst_sync.sv

// UNITS
rtl/funnel/gz_funnel_in.sv
rtl/funnel/gz_funnel_arb.sv
rtl/funnel/gz_funnel_trq.sv
rtl/funnel/gz_funnel_cti.sv
rtl/funnel/gz_funnel_cap.sv
rtl/funnel/gz_funnel_buf.sv
rtl/funnel/gz_funnel_regs.sv
rtl/funnel/gz_funnel.sv
