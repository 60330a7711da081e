// Modulation constants of the per-layer reports

// 1/d and the LLR weight per unit SINR
function [19:0] inverse_distance;
  input [3:0] mod;
  begin
    case (mod)
      `VMD_MOD_QPSK:   inverse_distance = 20'd92682;
      `VMD_MOD_16QAM:  inverse_distance = 20'd207243;
      `VMD_MOD_64QAM:  inverse_distance = 20'd424722;
      `VMD_MOD_256QAM: inverse_distance = 20'd854485;
      default:         inverse_distance = 20'd0;
    endcase
  end
endfunction

function [19:0] llr_weight;
  input [3:0] mod;
  begin
    case (mod)
      `VMD_MOD_QPSK:   llr_weight = 20'd524288;
      `VMD_MOD_16QAM:  llr_weight = 20'd104858;
      `VMD_MOD_64QAM:  llr_weight = 20'd24966;
      `VMD_MOD_256QAM: llr_weight = 20'd6168;
      default:         llr_weight = 20'd0;
    endcase
  end
endfunction

function [5:0] bit_length53;
  input [52:0] value;
  integer b;
  begin
    bit_length53 = 0;
    for (b = 0; b < 53; b = b + 1) begin
      if (value[b]) begin
        bit_length53 = b[5:0] + 6'd1;
      end
    end
  end
endfunction
