// Sequencer pass choice

`include "vmd_defs.vh"

module vmd_seq_pass (
    input wire clk,
    input wire rst_n,
    input wire flush,
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */

    // Offered passes, by priority
    input wire                       iter_offer,
    input wire [    `VMD_SLOT_W-1:0] iter_slot,
    input wire [   `VMD_LAYER_W-1:0] iter_layers,
    input wire [     `VMD_ANT_W-1:0] iter_antennas,
    input wire [`VMD_ITER_CTX_W-1:0] iter_ctx,
    input wire [                1:0] iter_wslot,
    input wire                       mf_offer,
    input wire                       gram_offer,
    input wire [    `VMD_SLOT_W-1:0] gram_slot,
    input wire                       gram_hreg,
    input wire [   `VMD_LAYER_W-1:0] gram_layers,
    input wire [     `VMD_ANT_W-1:0] gram_antennas,
    input wire                       gram_buf,
    input wire                       gram_iter,
    input wire                       re_offer,
    input wire                       filter_offer,
    input wire [    `VMD_SLOT_W-1:0] re_slot,
    input wire                       re_hreg,
    input wire [   `VMD_LAYER_W-1:0] re_layers,
    input wire [     `VMD_ANT_W-1:0] re_antennas,
    input wire                       re_buf,
    input wire [   `VMD_SHIFT_W-1:0] re_shift,
    input wire [`VMD_ITER_CTX_W-1:0] re_ctx,

    // Choose only when the array can take the pass
    input wire iter_live,

    output wire take_iter,
    output wire take_mf,
    output wire take_gram,
    output wire take_re,
    output wire take_any,

    output wire                       pass_valid,
    input  wire                       pass_ready,
    output reg  [    `VMD_PASS_W-1:0] pass_type,
    output reg  [    `VMD_SLOT_W-1:0] pass_slot,
    output reg                        pass_hreg,
    output reg  [   `VMD_LAYER_W-1:0] pass_layers,
    output reg  [     `VMD_ANT_W-1:0] pass_antennas,
    output reg                        pass_ainv_buf,
    output reg  [   `VMD_SHIFT_W-1:0] pass_shift,
    output reg                        pass_iter,
    output reg  [`VMD_ITER_CTX_W-1:0] pass_ctx,
    output reg  [                1:0] pass_wslot
);

  localparam BOOK_W = 7;

  reg               pass_valid_reg;
  reg  [BOOK_W-1:0] book_left_reg;
  wire              pass_fire;
  wire              pass_load;
  wire              book_soon;
  wire [BOOK_W-1:0] pass_book;

  // Issue cycles of a pass at 64 PEs as the array books them, or 0 where not needed
  function [BOOK_W-1:0] book_cycles;
    input [`VMD_PASS_W-1:0] kind;
    input [`VMD_LAYER_W-1:0] layers;
    input [`VMD_ANT_W-1:0] antennas;
    begin
      if (kind == `VMD_PASS_ITER) begin
        book_cycles = 7'd12;
      end else if (kind == `VMD_PASS_GRAM) begin
        case (layers)
          5'd1, 5'd2: book_cycles = 7'd1;
          5'd3: book_cycles = 7'd2;
          5'd4: book_cycles = 7'd3;
          5'd5: book_cycles = 7'd4;
          5'd6: book_cycles = 7'd6;
          5'd7: book_cycles = 7'd7;
          5'd8: book_cycles = 7'd9;
          5'd9: book_cycles = 7'd12;
          5'd10: book_cycles = 7'd14;
          5'd11: book_cycles = 7'd17;
          5'd12: book_cycles = 7'd20;
          5'd13: book_cycles = 7'd23;
          5'd14: book_cycles = 7'd27;
          5'd15: book_cycles = 7'd30;
          default: book_cycles = 7'd34;
        endcase
      end else if (kind == `VMD_PASS_MF || kind == `VMD_PASS_RE) begin
        book_cycles = (antennas <= 7'd8) ? 7'd8 : (antennas <= 7'd16) ? 7'd12 :
                      (antennas <= 7'd32) ? 7'd24 : 7'd48;
      end else begin
        book_cycles = 7'd0;
      end
    end
  endfunction

  // While groups iterate, a pass is chosen in the cycle before the array frees, so that
  // an ITER pass whose operand completes meanwhile is not queued behind another pass.
  // The count only times the choice; pass_ready still gates acceptance.
  // A pass presented under abort stays presented through the flush cycle, in which the
  // array's ready is low too, and the flush clears it.
  assign pass_valid = pass_valid_reg;
  assign pass_fire = pass_valid && pass_ready;
  assign pass_book = book_cycles(pass_type, pass_layers, pass_antennas);
  assign book_soon = book_left_reg == 7'd1;
  assign pass_load = !abort && (iter_live ? (!pass_valid_reg && (pass_ready || book_soon)) :
                                            (!pass_valid_reg || pass_ready));
  assign take_iter = pass_load && iter_offer;
  assign take_mf = pass_load && !iter_offer && mf_offer;
  assign take_gram = pass_load && !iter_offer && !mf_offer && gram_offer;
  assign take_re = pass_load && !iter_offer && !mf_offer && !gram_offer && re_offer;
  assign take_any = take_iter || take_mf || take_gram || take_re;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pass_valid_reg <= 1'b0;
      book_left_reg  <= {BOOK_W{1'b0}};
    end else begin
      if (take_any) begin
        pass_valid_reg <= 1'b1;
      end else if (pass_fire) begin
        pass_valid_reg <= 1'b0;
      end
      if (pass_fire) begin
        book_left_reg <= (pass_book == {BOOK_W{1'b0}}) ? {BOOK_W{1'b0}} :
            pass_book - {{(BOOK_W - 1) {1'b0}}, 1'b1};
      end else if (book_left_reg != {BOOK_W{1'b0}}) begin
        book_left_reg <= book_left_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_iter) begin
      pass_type     <= `VMD_PASS_ITER;
      pass_slot     <= iter_slot;
      pass_hreg     <= 1'b0;
      pass_layers   <= iter_layers;
      pass_antennas <= iter_antennas;
      pass_ainv_buf <= 1'b0;
      pass_shift    <= {`VMD_SHIFT_W{1'b0}};
      pass_iter     <= 1'b0;
      pass_ctx      <= iter_ctx;
      pass_wslot    <= iter_wslot;
    end else if (take_mf) begin
      pass_type     <= `VMD_PASS_MF;
      pass_slot     <= re_slot;
      pass_hreg     <= re_hreg;
      pass_layers   <= re_layers;
      pass_antennas <= re_antennas;
      pass_ainv_buf <= 1'b0;
      pass_shift    <= {`VMD_SHIFT_W{1'b0}};
      pass_iter     <= 1'b0;
      pass_ctx      <= re_ctx;
      pass_wslot    <= 2'd0;
    end else if (take_gram) begin
      pass_type     <= `VMD_PASS_GRAM;
      pass_slot     <= gram_slot;
      pass_hreg     <= gram_hreg;
      pass_layers   <= gram_layers;
      pass_antennas <= gram_antennas;
      pass_ainv_buf <= gram_buf;
      pass_shift    <= {`VMD_SHIFT_W{1'b0}};
      pass_iter     <= gram_iter;
      pass_ctx      <= {`VMD_ITER_CTX_W{1'b0}};
      pass_wslot    <= 2'd0;
    end else if (take_re) begin
      pass_type     <= filter_offer ? `VMD_PASS_FILTER : `VMD_PASS_RE;
      pass_slot     <= re_slot;
      pass_hreg     <= re_hreg;
      pass_layers   <= re_layers;
      pass_antennas <= re_antennas;
      pass_ainv_buf <= re_buf;
      pass_shift    <= re_shift;
      pass_iter     <= 1'b0;
      pass_ctx      <= {`VMD_ITER_CTX_W{1'b0}};
      pass_wslot    <= 2'd0;
    end
  end

endmodule
