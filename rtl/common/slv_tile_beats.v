module slv_tile_beats (
    input  wire [3:0] tb_vmask,
    input  wire [2:0] tb_layers,
    input  wire [1:0] tb_mod,
    output wire [3:0] tb_beats,
    output wire [7:0] tb_llrs
);

  wire [2:0] tb_nvalid;
  wire [3:0] tb_bits;
  wire [7:0] tb_llrs_sum;

  assign tb_nvalid = {2'b00, tb_vmask[0]} + {2'b00, tb_vmask[1]} + {2'b00, tb_vmask[2]} + {2'b00, tb_vmask[3]};
  assign tb_bits = {tb_mod, 1'b0} + 4'd2;
  assign tb_llrs_sum = tb_nvalid * tb_layers * tb_bits;
  assign tb_llrs = tb_llrs_sum;
  assign tb_beats = tb_llrs_sum[7:4] + {3'b000, |tb_llrs_sum[3:0]};

endmodule
