// Shadow configuration registers and the active configuration loaded on ARM.
module gz_lat_regs_cfg
  import gz_lat_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register access from the access phase
    input  reg_addr_t        addr_i,
    input  logic             write_i,  // accepted write to a writable register
    input  logic      [31:0] wdata_i,
    input  logic      [31:0] wmask_i,
    input  logic             arm_i,
    output cfg_t             cfg_o,
    output logic      [31:0] word_o    // zero outside these registers
);

  `include "gz_assert.svh"

  localparam int unsigned WordW = 32;
  localparam int unsigned MapWords = Opcodes / 8;
  localparam reg_addr_t RegClassMapLast = RegClassMap0 + reg_addr_t'(4 * (MapWords - 1));

  typedef logic [WordW-1:0] word_t;

  function automatic word_t strobe_merge(word_t old_value, word_t new_value, word_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // RESET CONFIGURATION
  function automatic cfg_t cfg_reset();
    cfg_t value;
    value.class_map = '0;
    for (int c = 0; c < Classes; c++) begin
      value.cls[c].timeout    = '0;
      value.cls[c].slow       = StampMax;
      value.cls[c].limit      = LimitReset;
      value.cls[c].bin_linear = 1'b0;
      value.cls[c].bin_shift  = '0;
      value.cls[c].bin_base   = '0;
    end
    value.trig_en = SrcAll;
    value.evt_en  = SrcAll;
    return value;
  endfunction

  // ADDRESS DECODE
  logic                        map_sel;
  logic                        cls_sel;
  logic [$clog2(MapWords)-1:0] map_word;
  logic [          ClassW-1:0] cls_index;
  logic [                 2:0] cls_field;

  assign map_sel   = addr_i >= RegClassMap0 && addr_i <= RegClassMapLast;
  assign cls_sel   = addr_i >= RegClassCfg0 && addr_i < RegClassStat0;
  assign map_word  = addr_i[5:2];
  assign cls_index = addr_i[7:5];
  assign cls_field = addr_i[4:2];

  // SHADOW REGISTERS
  cfg_t shadow_q;
  word_t map_image;
  word_t map_new;
  word_t bin_image;
  logic bin_linear_new;
  logic [ShiftW-1:0] bin_shift_new;

  // Opcode 8k+j sits in bits 4j+2:4j of word k.
  always_comb begin
    map_image = '0;
    for (int j = 0; j < 8; j++) begin
      map_image[4*j+:ClassW] = shadow_q.class_map[8*map_word+j];
    end
  end

  assign bin_image = {
    19'd0, shadow_q.cls[cls_index].bin_shift, 7'd0, shadow_q.cls[cls_index].bin_linear
  };
  assign map_new = strobe_merge(map_image, wdata_i, wmask_i);
  assign bin_linear_new = wmask_i[0] ? wdata_i[0] : bin_image[0];
  assign bin_shift_new = wmask_i[8] ? wdata_i[8+:ShiftW] : bin_image[8+:ShiftW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= cfg_reset();
    end else if (write_i) begin
      if (map_sel) begin
        for (int j = 0; j < 8; j++) begin
          shadow_q.class_map[8*map_word+j] <= map_new[4*j+:ClassW];
        end
      end else if (cls_sel) begin
        case (32'(cls_field) * 4)
          CfgTimeout:
          shadow_q.cls[cls_index].timeout <= strobe_merge(
              shadow_q.cls[cls_index].timeout, wdata_i, wmask_i
          );
          CfgSlow:
          shadow_q.cls[cls_index].slow <= strobe_merge(
              shadow_q.cls[cls_index].slow, wdata_i, wmask_i
          );
          CfgLimit:
          shadow_q.cls[cls_index].limit <= OutW'(strobe_merge(
              WordW'(shadow_q.cls[cls_index].limit), wdata_i, wmask_i
          ));
          CfgBin: begin
            shadow_q.cls[cls_index].bin_linear <= bin_linear_new;
            shadow_q.cls[cls_index].bin_shift  <= bin_shift_new;
          end
          CfgBinBase:
          shadow_q.cls[cls_index].bin_base <= strobe_merge(
              shadow_q.cls[cls_index].bin_base, wdata_i, wmask_i
          );
          default: ;
        endcase
      end else begin
        case (addr_i)
          RegTrigEnable:
          shadow_q.trig_en <= NumSrc'(strobe_merge(WordW'(shadow_q.trig_en), wdata_i, wmask_i));
          RegEvtEnable:
          shadow_q.evt_en <= NumSrc'(strobe_merge(WordW'(shadow_q.evt_en), wdata_i, wmask_i));
          default: ;
        endcase
      end
    end
  end

  // ACTIVE CONFIGURATION
  cfg_t active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= cfg_reset();
    end else if (arm_i) begin
      active_q <= shadow_q;
    end
  end

  assign cfg_o = active_q;

  // READ
  always_comb begin
    word_o = '0;
    if (map_sel) begin
      word_o = map_image;
    end else if (cls_sel) begin
      case (32'(cls_field) * 4)
        CfgTimeout: word_o = shadow_q.cls[cls_index].timeout;
        CfgSlow:    word_o = shadow_q.cls[cls_index].slow;
        CfgLimit:   word_o = WordW'(shadow_q.cls[cls_index].limit);
        CfgBin:     word_o = bin_image;
        CfgBinBase: word_o = shadow_q.cls[cls_index].bin_base;
        default:    ;
      endcase
    end else begin
      case (addr_i)
        RegTrigEnable: word_o = WordW'(shadow_q.trig_en);
        RegEvtEnable:  word_o = WordW'(shadow_q.evt_en);
        default:       ;
      endcase
    end
  end

  // ASSERTIONS
  `GZ_ASSERT(a_active_only_on_arm, !$past(arm_i) |-> $stable(active_q))
  `GZ_ASSERT(a_active_is_shadow, $past(arm_i) |-> active_q == $past(shadow_q))
  `GZ_ASSERT_KNOWN_IF(a_cfg_known, cfg_o, 1'b1)

  `GZ_COVER(c_arm, arm_i)
  `GZ_COVER(c_write_before_arm, write_i && (map_sel || cls_sel) ##2 arm_i)

endmodule
