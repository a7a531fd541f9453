// included by the factorization units of the covariance unit, after slv_irc.vh

// left for a nonnegative amount, arithmetic right for a negative one
function [SLV_IRC_ACC_W-1:0] slv_irc_shift_floor;
  input [SLV_IRC_ACC_W-1:0] value;
  input [SLV_IRC_SH_W-1:0] amount;
  begin
    if (amount[SLV_IRC_SH_W-1]) begin
      slv_irc_shift_floor = $signed(value) >>> (~amount + 1'b1);
    end else begin
      slv_irc_shift_floor = value << amount;
    end
  end
endfunction

// position of the leading one, 0 for a zero word
function [SLV_IRC_LEAD_W-1:0] slv_irc_lead;
  input [SLV_IRC_ACC_W-1:0] value;
  integer bit_idx;
  begin
    slv_irc_lead = {SLV_IRC_LEAD_W{1'b0}};
    for (bit_idx = 0; bit_idx < SLV_IRC_ACC_W; bit_idx = bit_idx + 1) begin
      if (value[bit_idx]) begin
        slv_irc_lead = bit_idx[SLV_IRC_LEAD_W-1:0];
      end
    end
  end
endfunction
