// Channel conditioner

`include "vmd_defs.vh"

module vmd_chan_cond (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              flush,
    input  wire [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc,
    // Channel stream from the read engine
    input  wire                              chan_beat_valid,
    input  wire [                     511:0] chan_beat_data,
    input  wire                              chan_beat_last,
    input  wire                              chan_beat_err,
    input  wire [           `VMD_SLOT_W-1:0] chan_beat_slot,
    // H load commands from the sequencer
    input  wire                              hload_valid,
    output wire                              hload_ready,
    input  wire [           `VMD_SLOT_W-1:0] hload_slot,
    input  wire                              hload_block_slot,
    input  wire [                       1:0] hload_est0,
    input  wire [                       1:0] hload_est1,
    input  wire [                      15:0] hload_weight,
    input  wire                              hload_hreg,
    input  wire                              hload_release,
    output reg                               hload_done_valid,
    output reg                               hload_done_hreg,
    output reg  [            `VMD_EXP_W-1:0] hload_done_exp,
    output reg  [         `VMD_SIGMA2_W-1:0] hload_done_sigma2,
    output reg                               hload_done_zero,
    output reg                               block_free_valid,
    // H rows to the array
    output reg                               h_row_valid,
    output reg                               h_row_hreg,
    output reg  [                       5:0] h_row_index,
    output reg  [                     511:0] h_row_data,
    // Data lane
    input  wire                              lane_pop,
    input  wire [   `VMD_LANE_POP_TAG_W-1:0] lane_pop_tag,
    output wire                              sb_rd_en,
    input  wire [                     511:0] sb_rd_data,
    input  wire                              sb_rd_err,
    output wire                              lane_valid,
    output wire [       `VMD_LANE_TAG_W-1:0] lane_tag,
    output wire [                     511:0] lane_data
);

  localparam IQ = `VMD_IQ_W;

  // Job fields
  function [`VMD_ANT_W-1:0] job_antennas;
    input [`VMD_SLOT_W-1:0] slot;
    begin
      job_antennas = job_desc[slot*`VMD_DESC_W+64+:`VMD_ANT_W];
    end
  endfunction

  function [15:0] job_layer_mask;
    input [`VMD_SLOT_W-1:0] slot;
    reg [`VMD_LAYER_W-1:0] layers;
    integer layer;
    begin
      layers = job_desc[slot*`VMD_DESC_W+72+:`VMD_LAYER_W];
      for (layer = 0; layer < 16; layer = layer + 1) begin
        job_layer_mask[layer] = (layer < layers);
      end
    end
  endfunction

  // Register the arriving beat
  reg                   in_valid_reg;
  reg                   in_last_reg;
  reg [`VMD_SLOT_W-1:0] in_slot_reg;
  reg [          511:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= chan_beat_valid;
    end
  end

  always @(posedge clk) begin
    in_last_reg <= chan_beat_last;
    in_slot_reg <= chan_beat_slot;
    in_data_reg <= chan_beat_data;
  end

  // Place rows by estimate and antenna; blocks fill the slots in turn
  reg                   fill_block_reg;
  reg  [           5:0] fill_row_reg;
  reg  [           1:0] fill_est_reg;
  wire [`VMD_ANT_W-1:0] fill_antennas = job_antennas(in_slot_reg);
  wire                  fill_row_last = ({1'b0, fill_row_reg} == fill_antennas - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_block_reg <= 1'b0;
      fill_row_reg   <= 6'd0;
      fill_est_reg   <= 2'd0;
    end else if (in_valid_reg) begin
      if (in_last_reg) begin
        fill_block_reg <= !fill_block_reg;
        fill_row_reg   <= 6'd0;
        fill_est_reg   <= 2'd0;
      end else if (fill_row_last) begin
        fill_row_reg <= 6'd0;
        fill_est_reg <= fill_est_reg + 1'b1;
      end else begin
        fill_row_reg <= fill_row_reg + 1'b1;
      end
    end
  end

  // Block exponent
  wire                  exp_valid;
  wire                  exp_block;
  wire [`VMD_EXP_W-1:0] exp_value;
  wire                  exp_zero;

  vmd_chan_peak u_peak (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .row_valid(in_valid_reg),
      .row_last(in_last_reg),
      .row_block(fill_block_reg),
      .row_layer_mask(job_layer_mask(in_slot_reg)),
      .row_data(in_data_reg),
      .exp_valid(exp_valid),
      .exp_block(exp_block),
      .exp_value(exp_value),
      .exp_zero(exp_zero)
  );

  // Block slot state: filled blocks wait for their exponent, then serve loads
  reg [             1:0] block_ready_reg;
  reg [2*`VMD_EXP_W-1:0] block_exp_reg;
  reg [             1:0] block_zero_reg;
  reg                    release_pending_reg;
  reg                    release_block_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      block_ready_reg  <= 2'b00;
      block_free_valid <= 1'b0;
    end else begin
      block_free_valid <= release_pending_reg;
      if (exp_valid) begin
        block_ready_reg[exp_block] <= 1'b1;
      end
      if (release_pending_reg) begin
        block_ready_reg[release_block_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (exp_valid) begin
      block_exp_reg[exp_block*`VMD_EXP_W+:`VMD_EXP_W] <= exp_value;
      block_zero_reg[exp_block] <= exp_zero;
    end
  end

  // Sweep the rows of one estimate into an H register
  reg                    sweep_active_reg;
  reg  [            5:0] sweep_row_reg;
  reg                    sweep_block_reg;
  reg  [            1:0] sweep_est_reg;
  reg                    sweep_hreg_reg;
  reg                    sweep_release_reg;
  reg  [`VMD_SLOT_W-1:0] sweep_slot_reg;
  reg  [ `VMD_ANT_W-1:0] sweep_antennas_reg;
  reg  [           15:0] sweep_mask_reg;
  reg  [ `VMD_EXP_W-1:0] sweep_exp_reg;
  reg                    sweep_zero_reg;

  wire                   accept = hload_valid && hload_ready;
  wire                   sweep_last = ({1'b0, sweep_row_reg} == sweep_antennas_reg - 1'b1);

  assign hload_ready = rst_n && !sweep_active_reg && block_ready_reg[hload_block_slot];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sweep_active_reg <= 1'b0;
      release_pending_reg <= 1'b0;
    end else begin
      release_pending_reg <= sweep_active_reg && sweep_last && sweep_release_reg;
      if (accept) begin
        sweep_active_reg <= 1'b1;
      end else if (sweep_last) begin
        sweep_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      sweep_row_reg <= 6'd0;
      sweep_block_reg <= hload_block_slot;
      sweep_est_reg <= hload_est0;
      sweep_hreg_reg <= hload_hreg;
      sweep_release_reg <= hload_release;
      sweep_slot_reg <= hload_slot;
      sweep_antennas_reg <= job_antennas(hload_slot);
      sweep_mask_reg <= job_layer_mask(hload_slot);
      sweep_exp_reg <= block_exp_reg[hload_block_slot*`VMD_EXP_W+:`VMD_EXP_W];
      sweep_zero_reg <= block_zero_reg[hload_block_slot];
    end else if (sweep_active_reg) begin
      sweep_row_reg <= sweep_row_reg + 1'b1;
    end
    if (sweep_active_reg && sweep_last) begin
      release_block_reg <= sweep_block_reg;
    end
  end

  // Channel buffer
  wire [511:0] buf_rd_data;

  vmd_chan_buf u_buf (
      .clk(clk),
      .wr_valid(in_valid_reg),
      .wr_block(fill_block_reg),
      .wr_est(fill_est_reg),
      .wr_row(fill_row_reg),
      .wr_data(in_data_reg),
      .rd_valid(sweep_active_reg),
      .rd_block(sweep_block_reg),
      .rd_est(sweep_est_reg),
      .rd_row(sweep_row_reg),
      .rd_data(buf_rd_data)
  );

  // Normalize the row read last cycle: Hn = sat16(H * 2^e), zero above the job's layers
  reg                  read_valid_reg;
  reg                  read_hreg_reg;
  reg [           5:0] read_row_reg;
  reg [          15:0] read_mask_reg;
  reg [`VMD_EXP_W-1:0] read_exp_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_reg <= 1'b0;
      h_row_valid <= 1'b0;
    end else begin
      read_valid_reg <= sweep_active_reg;
      h_row_valid <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_hreg_reg <= sweep_hreg_reg;
    read_row_reg  <= sweep_row_reg;
    read_mask_reg <= sweep_mask_reg;
    read_exp_reg  <= sweep_exp_reg;
  end

  genvar part;
  generate
    for (part = 0; part < 32; part = part + 1) begin : g_part
      wire [  IQ-1:0] entry = buf_rd_data[IQ*part+:IQ];
      wire [2*IQ-2:0] scaled = {{(IQ - 1) {entry[IQ-1]}}, entry} << read_exp_reg;
      wire            high_clear = (scaled[2*IQ-2:IQ-1] == {IQ{1'b0}});
      wire            high_set = (scaled[2*IQ-2:IQ-1] == {IQ{1'b1}});

      always @(posedge clk) begin
        if (!read_mask_reg[part/2]) begin
          h_row_data[IQ*part+:IQ] <= {IQ{1'b0}};
        end else if (!scaled[2*IQ-2] && !high_clear) begin
          h_row_data[IQ*part+:IQ] <= {1'b0, {(IQ - 1) {1'b1}}};
        end else if (scaled[2*IQ-2] && !high_set) begin
          h_row_data[IQ*part+:IQ] <= {1'b1, {(IQ - 1) {1'b0}}};
        end else begin
          h_row_data[IQ*part+:IQ] <= scaled[IQ-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    h_row_hreg  <= read_hreg_reg;
    h_row_index <= read_row_reg;
  end

  // Mean noise variance of the job's antennas, scaled by the exponent
  reg                    noise_valid_reg;
  reg                    noise_first_reg;
  reg                    noise_last_reg;
  reg [`VMD_NOISE_W-1:0] noise_value_reg;
  reg [  `VMD_ANT_W-1:0] noise_antennas_reg;
  reg [  `VMD_EXP_W-1:0] noise_exp_reg;
  reg                    noise_hreg_reg;
  reg                    noise_zero_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      noise_valid_reg <= 1'b0;
    end else begin
      noise_valid_reg <= sweep_active_reg;
    end
  end

  always @(posedge clk) begin
    noise_first_reg <= (sweep_row_reg == 6'd0);
    noise_last_reg <= sweep_last;
    noise_value_reg <= job_desc[sweep_slot_reg*`VMD_DESC_W+`VMD_D_NOISE_LSB+
                                sweep_row_reg*`VMD_NOISE_W+:`VMD_NOISE_W];
    noise_antennas_reg <= sweep_antennas_reg;
    noise_exp_reg <= sweep_exp_reg;
    noise_hreg_reg <= sweep_hreg_reg;
    noise_zero_reg <= sweep_zero_reg;
  end

  wire                     sigma2_valid;
  wire [`VMD_SIGMA2_W-1:0] sigma2;

  vmd_chan_noise u_noise (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .noise_valid(noise_valid_reg),
      .noise_first(noise_first_reg),
      .noise_last(noise_last_reg),
      .noise_value(noise_value_reg),
      .antennas(noise_antennas_reg),
      .exponent(noise_exp_reg),
      .sigma2_valid(sigma2_valid),
      .sigma2(sigma2)
  );

  // Report the load once sigma^2 is ready; the rows have left by then. A zero
  // block reports zero sigma^2, so its Gram matrix is zero and the solver flags it.
  localparam DONE_DELAY = 7;
  wire                  done_hreg;
  wire [`VMD_EXP_W-1:0] done_exp;
  wire                  done_zero;

  vmd_array_pipe #(
      .WIDTH(2 + `VMD_EXP_W),
      .DEPTH(DONE_DELAY)
  ) u_done_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({noise_hreg_reg, noise_zero_reg, noise_exp_reg}),
      .out_data({done_hreg, done_zero, done_exp})
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      hload_done_valid <= 1'b0;
    end else begin
      hload_done_valid <= sigma2_valid;
    end
  end

  always @(posedge clk) begin
    hload_done_hreg <= done_hreg;
    hload_done_exp <= done_exp;
    hload_done_zero <= done_zero;
    hload_done_sigma2 <= done_zero ? {`VMD_SIGMA2_W{1'b0}} : sigma2;
  end

  // Data lane
  vmd_data_lane u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .lane_pop(lane_pop),
      .lane_pop_tag(lane_pop_tag),
      .lane_weights({`VMD_SLOTS * `VMD_MAX_ANT{`VMD_WEIGHT_ONE}}),
      .sb_rd_en(sb_rd_en),
      .sb_rd_data(sb_rd_data),
      .sb_rd_err(sb_rd_err),
      .lane_valid(lane_valid),
      .lane_tag(lane_tag),
      .lane_data(lane_data)
  );

endmodule
