// Layer descriptor fields for testbench monitors

typedef struct {
  logic [31:0] lcfg;
  logic [31:0] lshape;
  logic [31:0] lchan;
  logic [31:0] ltile;
  logic [31:0] lpitch;
  bit          fc;
  bit          dw;
  bit          act16;
  bit          wgt16;
  bit          out16;
  bit          pool;
  bit          s2;
  bit          casin;
  bit          casout;
  longint      kh;
  longint      kw;
  longint      in_w;
  longint      in_h;
  longint      in_c;
  longint      out_c;
  longint      out_w;
  longint      out_h;
} desc_fields_t;

// Unpack the configuration, shape, channel, tile and pitch words and derive the output size
function automatic desc_fields_t desc_fields(input logic [63:0] word0, input logic [63:0] word1,
                                             input logic [63:0] word3);
  desc_fields_t f;
  longint pad_w, pad_h;
  f.lcfg = word0[31:0];
  f.lshape = word0[63:32];
  f.lchan = word1[31:0];
  f.ltile = word1[63:32];
  f.lpitch = word3[63:32];
  f.fc = f.lcfg[1:0] == 2'd2;
  f.dw = f.lcfg[1:0] == 2'd1;
  f.act16 = f.lcfg[4];
  f.wgt16 = f.lcfg[5];
  f.out16 = f.lcfg[6];
  f.pool = f.lcfg[8];
  f.s2 = f.lcfg[9];
  f.casin = f.lcfg[10];
  f.casout = f.lcfg[11];
  f.kh = longint'(f.lcfg[14:12]);
  f.kw = longint'(f.lcfg[18:16]);
  pad_h = longint'(f.lcfg[21:20]) + longint'(f.lcfg[23:22]);
  pad_w = longint'(f.lcfg[25:24]) + longint'(f.lcfg[27:26]);
  f.in_w = longint'(f.lshape[9:0]);
  f.in_h = longint'(f.lshape[25:16]);
  f.in_c = longint'(f.lchan[13:0]);
  f.out_c = longint'(f.lchan[29:16]);
  if (f.fc) begin
    f.out_w = 1;
    f.out_h = 1;
  end else begin
    f.out_w = f.in_w + pad_w >= f.kw ? ((f.in_w + pad_w - f.kw) >> f.s2) + 1 : 0;
    f.out_h = f.in_h + pad_h >= f.kh ? ((f.in_h + pad_h - f.kh) >> f.s2) + 1 : 0;
  end
  return f;
endfunction
