module tile_capture #(
    parameter bit XHeavy = 1'b0
) (
    input  logic [8191:0] state_i,
    input  logic [8191:0] xfill_i,
    output logic [8191:0] next_o
);

  localparam int unsigned NumChains = 256;
  localparam int unsigned ChainLength = 32;
  localparam int unsigned NumXBase = 16;
  localparam int unsigned NumXHeavy = 48;

  typedef struct packed {
    logic [7:0]  chain;
    logic [31:0] positions;
  } x_source_t;

  // x sources, one position mask per listed chain
  localparam x_source_t XSourceBase[NumXBase] = '{
      '{8'd19, 32'h7ff8_0000},
      '{8'd24, 32'hf500_0000},
      '{8'd29, 32'h001f_7800},
      '{8'd35, 32'h002f_ea00},
      '{8'd37, 32'h002f_c000},
      '{8'd44, 32'h0003_ff80},
      '{8'd46, 32'h0003_f7f2},
      '{8'd48, 32'h2fe8_0000},
      '{8'd77, 32'h003e_fe00},
      '{8'd109, 32'h0003_cffc},
      '{8'd123, 32'h1c5f_8000},
      '{8'd165, 32'h0007_ec00},
      '{8'd187, 32'h0003_b7c0},
      '{8'd202, 32'h03b8_0000},
      '{8'd214, 32'h0000_00ad},
      '{8'd222, 32'h0000_017f}
  };

  // added on top of the base list when XHeavy is set
  localparam x_source_t XSourceHeavy[NumXHeavy] = '{
      '{8'd11, 32'h7fff_fea0},
      '{8'd12, 32'h1bfe_cbfd},
      '{8'd15, 32'h00ff_ef7c},
      '{8'd16, 32'h0037_7f00},
      '{8'd30, 32'h003a_ef00},
      '{8'd32, 32'h1fff_fe00},
      '{8'd40, 32'h0dff_fbfc},
      '{8'd41, 32'h3fec_f800},
      '{8'd50, 32'h001f_fa7e},
      '{8'd52, 32'h7fff_eff8},
      '{8'd62, 32'h0eff_f7ff},
      '{8'd64, 32'h2dde_ee5c},
      '{8'd68, 32'h0001_ffe0},
      '{8'd72, 32'h1bea_f800},
      '{8'd73, 32'h1bef_f980},
      '{8'd92, 32'h0bfe_6f80},
      '{8'd96, 32'h6ebe_efc0},
      '{8'd98, 32'h0000_2f94},
      '{8'd115, 32'h035f_ffef},
      '{8'd121, 32'h0007_fdfe},
      '{8'd129, 32'h00ef_bf00},
      '{8'd130, 32'h1f64_e000},
      '{8'd131, 32'h1dbf_d780},
      '{8'd149, 32'h00fb_ddff},
      '{8'd158, 32'h0fff_bde0},
      '{8'd160, 32'h003e_e700},
      '{8'd162, 32'h017f_eff0},
      '{8'd163, 32'h0fff_babc},
      '{8'd166, 32'h01ef_7ffc},
      '{8'd167, 32'h00f7_ddc0},
      '{8'd168, 32'h02cd_d800},
      '{8'd170, 32'h00ed_df80},
      '{8'd171, 32'h007f_dffe},
      '{8'd172, 32'h00ef_f7be},
      '{8'd173, 32'h000f_fdbe},
      '{8'd182, 32'h02ff_b73c},
      '{8'd184, 32'h3fff_ff84},
      '{8'd185, 32'h36ff_b800},
      '{8'd189, 32'h03fb_ff7c},
      '{8'd200, 32'h06f5_fffe},
      '{8'd210, 32'h0ffa_fc60},
      '{8'd228, 32'h0000_0bff},
      '{8'd231, 32'h01db_ffce},
      '{8'd243, 32'h3fff_fe00},
      '{8'd245, 32'h6ebf_ff70},
      '{8'd246, 32'h03ff_bf80},
      '{8'd251, 32'h00fe_5ef0},
      '{8'd253, 32'h0077_eda8}
  };

  typedef logic [NumChains-1:0][ChainLength-1:0] x_map_t;

  function automatic x_map_t build_x_map();
    x_map_t map;
    map = '0;
    for (int unsigned i = 0; i < NumXBase; i++) begin
      map[XSourceBase[i].chain] |= XSourceBase[i].positions;
    end
    if (XHeavy) begin
      for (int unsigned i = 0; i < NumXHeavy; i++) begin
        map[XSourceHeavy[i].chain] |= XSourceHeavy[i].positions;
      end
    end
    return map;
  endfunction

  localparam x_map_t XMap = build_x_map();

  localparam int unsigned NumFlops = NumChains * ChainLength;

  typedef logic [NumFlops-1:0] flops_t;

  // flops of one gate group, every fourth flop of a chain from an offset of -3 * chain
  function automatic flops_t group_mask(int unsigned group);
    flops_t mask;
    for (int unsigned chain = 0; chain < NumChains; chain++) begin
      mask[chain*ChainLength+:ChainLength] = {(ChainLength / 4) {4'b0001}}
          << ((group + 4 - (3 * chain) % 4) % 4);
    end
    return mask;
  endfunction

  localparam flops_t XMask = flops_t'(XMap);
  localparam flops_t ChainFirst = {NumChains{{(ChainLength - 1) {1'b0}}, 1'b1}};
  localparam flops_t ChainLast = {NumChains{1'b1, {(ChainLength - 1) {1'b0}}}};
  localparam flops_t Group0 = group_mask(0);
  localparam flops_t Group1 = group_mask(1);
  localparam flops_t Group2 = group_mask(2);
  localparam flops_t Group3 = group_mask(3);

  // The pulse is a function, so that synthesis leaves no named nets between the
  // ports and the gates of the netlist that the pattern tool reads.
  function automatic flops_t capture(flops_t state, flops_t xfill);
    flops_t up;
    flops_t down;
    flops_t side;
    flops_t gates;

    // neighbours, wrapping within a chain and from the last chain to the first
    up = ((state << 1) & ~ChainFirst) | ((state >> (ChainLength - 1)) & ChainFirst);
    down = ((state >> 1) & ~ChainLast) | ((state << (ChainLength - 1)) & ChainLast);
    side = {state[ChainLength-1:0], state[NumFlops-1:ChainLength]};

    // The mux carries the consensus term (s & down), so that an unknown select gives the
    // same result as a per-bit conditional operator in a four-state simulator.
    gates = (Group0 & (state ^ (up & side)))
        | (Group1 & (down ^ (state | side)))
        | (Group2 & ~(side ^ (state & down)))
        | (Group3 & (up ^ ((side & state) | (~side & down) | (state & down))));

    return (XMask & xfill) | (~XMask & gates);
  endfunction

  assign next_o = capture(state_i, xfill_i);

endmodule
