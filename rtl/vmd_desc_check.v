// Descriptor field validation

`include "vmd_defs.vh"

module vmd_desc_check #(
    // Implemented features, one bit per FEATURE_* position below
    parameter [4:0] FEATURES     = 5'b00000,
    // Most antennas that the array holds, 0 when it holds no job
    parameter       MAX_ANTENNAS = 64
) (
    input wire clk,
    input wire rst_n,

    input  wire                       beat_valid,
    input  wire [                2:0] beat_index,
    input  wire [`VMD_AXI_DATA_W-1:0] beat_data,
    input  wire                       check_start,
    output wire                       check_done,
    output wire [   `VMD_FIELD_W-1:0] check_field
);

  // Feature bits, each one reported as UNSUPPORTED while clear
  localparam FEATURE_ITERATIVE = 0;
  localparam FEATURE_INTERP = 1;
  localparam FEATURE_WHITEN = 2;
  localparam FEATURE_MULTI_PRB = 3;
  localparam FEATURE_FEW_ANTENNAS = 4;

  localparam SYMBOLS = `VMD_SYMBOLS;
  localparam LAYERS = `VMD_MAX_LAYERS;
  localparam CFG_W = `VMD_D_SYMBOL_CFG_W;
  localparam MOD_W = `VMD_D_LAYER_MOD_W;
  localparam UE_W = `VMD_D_LAYER_UE_W;
  localparam BEAT_W = `VMD_AXI_DATA_W;
  localparam STAGES = 5;
  localparam [7:0] ANTENNA_LIMIT = MAX_ANTENNAS;

  // Capture the fields of beats 0 and 1 as they arrive
  reg [              1:0] mode_reg;
  reg [              2:0] iters_reg;
  reg                     whiten_reg;
  reg [              1:0] block_reg;
  reg                     time_mode_reg;
  reg [              2:0] est_count_reg;
  reg [              7:0] antennas_reg;
  reg [              7:0] layers_reg;
  reg [              8:0] prb_start_reg;
  reg [              8:0] prb_count_reg;
  reg [ `VMD_SYMBOLS-1:0] symbol_mask_reg;
  reg [             31:0] stride_reg;
  reg [SYMBOLS*CFG_W-1:0] symbol_cfg_reg;
  reg [ LAYERS*MOD_W-1:0] layer_mod_reg;
  reg [  LAYERS*UE_W-1:0] layer_ue_reg;

  always @(posedge clk) begin
    if (beat_valid && beat_index == 3'd0) begin
      mode_reg        <= beat_data[`VMD_D_MODE];
      iters_reg       <= beat_data[`VMD_D_ITERS];
      whiten_reg      <= beat_data[`VMD_D_WHITEN];
      block_reg       <= beat_data[`VMD_D_BLOCK];
      time_mode_reg   <= beat_data[`VMD_D_TIME_MODE];
      est_count_reg   <= beat_data[`VMD_D_EST_COUNT];
      antennas_reg    <= beat_data[`VMD_D_ANTENNAS];
      layers_reg      <= beat_data[`VMD_D_LAYERS];
      prb_start_reg   <= beat_data[`VMD_D_PRB_START];
      prb_count_reg   <= beat_data[`VMD_D_PRB_COUNT];
      symbol_mask_reg <= beat_data[`VMD_D_SYMBOL_MASK];
      stride_reg      <= beat_data[`VMD_D_SYMBOL_STRIDE];
    end
    if (beat_valid && beat_index == 3'd1) begin
      symbol_cfg_reg <= beat_data[`VMD_D_SYMBOL_CFG_LSB-BEAT_W+:SYMBOLS*CFG_W];
      layer_mod_reg  <= beat_data[`VMD_D_LAYER_MOD_LSB-BEAT_W+:LAYERS*MOD_W];
      layer_ue_reg   <= beat_data[`VMD_D_LAYER_UE_LSB-BEAT_W+:LAYERS*UE_W];
    end
  end

  // Stage 1: per-field, per-symbol and per-layer rule checks
  reg     [ STAGES-1:0] stage_valid_reg;
  reg                   fail_mode_reg;
  reg                   fail_iters_reg;
  reg                   fail_block_reg;
  reg                   fail_time_reg;
  reg                   fail_est_reg;
  reg                   fail_antennas_reg;
  reg                   fail_layers_reg;
  reg                   fail_prb_range_reg;
  reg                   fail_mask_reg;
  reg     [SYMBOLS-1:0] fail_cfg_reg;
  reg     [ LAYERS-1:0] fail_mod_reg;
  reg     [ LAYERS-1:0] fail_ue_reg;
  reg                   fail_unsupported_reg;
  reg     [        9:0] prb_end_reg;

  reg     [SYMBOLS-1:0] cfg_bad;
  reg     [ LAYERS-1:0] mod_bad;
  reg     [ LAYERS-1:0] ue_bad;
  integer               index;

  always @(*) begin
    for (index = 0; index < SYMBOLS; index = index + 1) begin
      if (time_mode_reg == `VMD_TIME_INTERP) begin
        cfg_bad[index] = symbol_mask_reg[index] &&
                         symbol_cfg_reg[CFG_W*index+:CFG_W] > `VMD_INTERP_ONE;
      end else begin
        cfg_bad[index] = symbol_mask_reg[index] &&
                         symbol_cfg_reg[CFG_W*index+:CFG_W] >= {13'd0, est_count_reg};
      end
    end
    for (index = 0; index < LAYERS; index = index + 1) begin
      mod_bad[index] = index < layers_reg &&
                       (layer_mod_reg[MOD_W*index+:MOD_W] < `VMD_MOD_QPSK ||
                        layer_mod_reg[MOD_W*index+:MOD_W] > `VMD_MOD_256QAM);
      if (index == 0) begin
        ue_bad[index] = layers_reg != 8'd0 && layer_ue_reg[UE_W-1:0] != {UE_W{1'b0}};
      end else begin
        ue_bad[index] = index < layers_reg &&
            ((layer_ue_reg[UE_W*index+:UE_W] != layer_ue_reg[UE_W*(index-1)+:UE_W] &&
              layer_ue_reg[UE_W*index+:UE_W] != layer_ue_reg[UE_W*(index-1)+:UE_W] + 1'b1) ||
             (layer_ue_reg[UE_W*index+:UE_W] == layer_ue_reg[UE_W*(index-1)+:UE_W] &&
              layer_mod_reg[MOD_W*index+:MOD_W] != layer_mod_reg[MOD_W*(index-1)+:MOD_W]));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], check_start};
    end
  end

  always @(posedge clk) begin
    if (check_start) begin
      fail_mode_reg <= mode_reg > `VMD_MODE_ITERATIVE;
      fail_iters_reg <= mode_reg == `VMD_MODE_ITERATIVE && (iters_reg < 3'd1 || iters_reg > 3'd4);
      fail_block_reg <= block_reg > `VMD_BLOCK_4PRB;
      fail_time_reg <= time_mode_reg == `VMD_TIME_INTERP && est_count_reg != 3'd2;
      fail_est_reg <= est_count_reg < 3'd1 || est_count_reg > `VMD_MAX_EST;
      fail_antennas_reg  <= antennas_reg < `VMD_MIN_ANT || antennas_reg > `VMD_MAX_ANT ||
                            antennas_reg[2:0] != 3'd0;
      fail_layers_reg    <= layers_reg < 8'd1 || layers_reg > `VMD_MAX_LAYERS ||
                            layers_reg > antennas_reg;
      fail_prb_range_reg <= prb_start_reg > `VMD_CARRIER_PRBS - 1 || prb_count_reg < 9'd1 ||
                            prb_count_reg > `VMD_CARRIER_PRBS;
      fail_mask_reg <= symbol_mask_reg == {SYMBOLS{1'b0}};
      fail_cfg_reg <= cfg_bad;
      fail_mod_reg <= mod_bad;
      fail_ue_reg <= ue_bad;
      fail_unsupported_reg <=
          (mode_reg == `VMD_MODE_ITERATIVE && !FEATURES[FEATURE_ITERATIVE]) ||
          (time_mode_reg == `VMD_TIME_INTERP && !FEATURES[FEATURE_INTERP]) ||
          (whiten_reg && !FEATURES[FEATURE_WHITEN]) ||
          (block_reg != `VMD_BLOCK_1PRB && !FEATURES[FEATURE_MULTI_PRB]) ||
          (antennas_reg < `VMD_MAX_ANT && !FEATURES[FEATURE_FEW_ANTENNAS]) ||
          antennas_reg > ANTENNA_LIMIT;
      prb_end_reg <= prb_start_reg + prb_count_reg;
    end
  end

  // Stage 2: reduce the vectors and form the span in antenna-PRB units
  reg        fail_prb_reg;
  reg        fail_cfg_any_reg;
  reg        fail_mod_any_reg;
  reg        fail_ue_any_reg;
  reg [17:0] span_units_reg;

  always @(posedge clk) begin
    if (stage_valid_reg[0]) begin
      fail_prb_reg     <= fail_prb_range_reg || prb_end_reg > `VMD_CARRIER_PRBS;
      fail_cfg_any_reg <= |fail_cfg_reg;
      fail_mod_any_reg <= |fail_mod_reg;
      fail_ue_any_reg  <= |fail_ue_reg;
      span_units_reg   <= prb_end_reg * antennas_reg;
    end
  end

  // Stage 3: span of one symbol in bytes, 12 subcarriers of 4 bytes per antenna
  reg [23:0] span_bytes_reg;

  always @(posedge clk) begin
    if (stage_valid_reg[1]) begin
      span_bytes_reg <= {1'b0, span_units_reg, 5'd0} + {2'b0, span_units_reg, 4'd0};
    end
  end

  // Stage 4: stride rule
  reg fail_stride_reg;

  always @(posedge clk) begin
    if (stage_valid_reg[2]) begin
      fail_stride_reg <= stride_reg < {8'd0, span_bytes_reg};
    end
  end

  // Stage 5: first failing rule in field-code order
  reg [`VMD_FIELD_W-1:0] field_reg;

  always @(posedge clk) begin
    if (stage_valid_reg[3]) begin
      if (fail_mode_reg) begin
        field_reg <= `VMD_FIELD_MODE;
      end else if (fail_iters_reg) begin
        field_reg <= `VMD_FIELD_ITERS;
      end else if (fail_block_reg) begin
        field_reg <= `VMD_FIELD_BLOCK;
      end else if (fail_time_reg) begin
        field_reg <= `VMD_FIELD_TIME_MODE;
      end else if (fail_est_reg) begin
        field_reg <= `VMD_FIELD_EST_COUNT;
      end else if (fail_antennas_reg) begin
        field_reg <= `VMD_FIELD_ANTENNAS;
      end else if (fail_layers_reg) begin
        field_reg <= `VMD_FIELD_LAYERS;
      end else if (fail_prb_reg) begin
        field_reg <= `VMD_FIELD_PRB;
      end else if (fail_mask_reg) begin
        field_reg <= `VMD_FIELD_SYMBOL_MASK;
      end else if (fail_cfg_any_reg) begin
        field_reg <= `VMD_FIELD_SYMBOL_CFG;
      end else if (fail_mod_any_reg) begin
        field_reg <= `VMD_FIELD_LAYER_MOD;
      end else if (fail_ue_any_reg) begin
        field_reg <= `VMD_FIELD_LAYER_UE;
      end else if (fail_stride_reg) begin
        field_reg <= `VMD_FIELD_STRIDE;
      end else if (fail_unsupported_reg) begin
        field_reg <= `VMD_FIELD_UNSUPPORTED;
      end else begin
        field_reg <= `VMD_FIELD_NONE;
      end
    end
  end

  wire unused_bits = &{1'b0, beat_data[511:384], beat_data[255:224]};

  assign check_done  = stage_valid_reg[STAGES-1];
  assign check_field = field_reg;

endmodule
