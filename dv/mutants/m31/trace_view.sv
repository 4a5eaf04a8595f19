// The trace writer with its stream bit taken from alt_stream_i while it is disabled (Free set),
// or always from its configuration (Free clear).
module trace_view
  import gz_pkg::*;
#(
    parameter bit Free = 1'b0
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  trace_cfg_t        cfg_i,
    input  logic              alt_stream_i,
    input  logic              err_clr_i,
    output logic              evt_pop_o,
    input  logic              evt_empty_i,
    input  logic              evt_data_valid_i,
    input  logic [  RecW-1:0] evt_data_i,
    input  logic              swp_valid_i,
    output logic              swp_ready_o,
    input  logic [  RecW-1:0] swp_data_i,
    output logic              rec_valid_o,
    input  logic              rec_ready_i,
    output logic [  RecW-1:0] rec_data_o,
    output logic [       3:0] awid_o,
    output logic [      47:0] awaddr_o,
    output logic [       7:0] awlen_o,
    output logic              awvalid_o,
    input  logic              awready_i,
    output logic [  RecW-1:0] wdata_o,
    output logic              wlast_o,
    output logic              wvalid_o,
    input  logic              wready_i,
    input  logic [       3:0] bid_i,
    input  logic [       1:0] bresp_i,
    input  logic              bvalid_i,
    output logic              bready_o,
    output logic              idle_o,
    output logic              error_o,
    output logic [       1:0] resp_o,
    output logic              full_o,
    output logic              err_pulse_o,
    output logic              wmark_pulse_o,
    output logic [      31:0] wrptr_o,
    output logic [      31:0] lost_o
);

  trace_cfg_t cfg;

  always_comb begin
    cfg = cfg_i;
    if (Free && !cfg_i.enable) begin
      cfg.stream = alt_stream_i;
    end
  end

  gz_trace u_trace (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .err_clr_i       (err_clr_i),
      .evt_pop_o       (evt_pop_o),
      .evt_empty_i     (evt_empty_i),
      .evt_data_valid_i(evt_data_valid_i),
      .evt_data_i      (evt_data_i),
      .swp_valid_i     (swp_valid_i),
      .swp_ready_o     (swp_ready_o),
      .swp_data_i      (swp_data_i),
      .rec_valid_o     (rec_valid_o),
      .rec_ready_i     (rec_ready_i),
      .rec_data_o      (rec_data_o),
      .awid_o          (awid_o),
      .awaddr_o        (awaddr_o),
      .awlen_o         (awlen_o),
      .awvalid_o       (awvalid_o),
      .awready_i       (awready_i),
      .wdata_o         (wdata_o),
      .wlast_o         (wlast_o),
      .wvalid_o        (wvalid_o),
      .wready_i        (wready_i),
      .bid_i           (bid_i),
      .bresp_i         (bresp_i),
      .bvalid_i        (bvalid_i),
      .bready_o        (bready_o),
      .idle_o          (idle_o),
      .error_o         (error_o),
      .resp_o          (resp_o),
      .full_o          (full_o),
      .err_pulse_o     (err_pulse_o),
      .wmark_pulse_o   (wmark_pulse_o),
      .wrptr_o         (wrptr_o),
      .lost_o          (lost_o)
  );

endmodule
