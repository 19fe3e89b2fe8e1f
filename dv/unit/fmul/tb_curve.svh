`ifdef CURVE_TOY64
localparam int FIELD_BITS = gv_curve_pkg::TOY64_FIELD_BITS;
localparam logic [383:0] CURVE_P = gv_curve_pkg::TOY64_P;
localparam logic [63:0] CURVE_NINV = gv_curve_pkg::TOY64_P_NINV;
localparam logic [383:0] CURVE_ONE = gv_curve_pkg::TOY64_MONT_ONE;
localparam string CURVE_NAME = "TOY64";
`elsif CURVE_TOY96
localparam int FIELD_BITS = gv_curve_pkg::TOY96_FIELD_BITS;
localparam logic [383:0] CURVE_P = gv_curve_pkg::TOY96_P;
localparam logic [63:0] CURVE_NINV = gv_curve_pkg::TOY96_P_NINV;
localparam logic [383:0] CURVE_ONE = gv_curve_pkg::TOY96_MONT_ONE;
localparam string CURVE_NAME = "TOY96";
`elsif CURVE_TOY128
localparam int FIELD_BITS = gv_curve_pkg::TOY128_FIELD_BITS;
localparam logic [383:0] CURVE_P = gv_curve_pkg::TOY128_P;
localparam logic [63:0] CURVE_NINV = gv_curve_pkg::TOY128_P_NINV;
localparam logic [383:0] CURVE_ONE = gv_curve_pkg::TOY128_MONT_ONE;
localparam string CURVE_NAME = "TOY128";
`else
localparam int FIELD_BITS = gv_curve_pkg::BLS12_381_FIELD_BITS;
localparam logic [383:0] CURVE_P = gv_curve_pkg::BLS12_381_P;
localparam logic [63:0] CURVE_NINV = gv_curve_pkg::BLS12_381_P_NINV;
localparam logic [383:0] CURVE_ONE = gv_curve_pkg::BLS12_381_MONT_ONE;
localparam string CURVE_NAME = "BLS12_381";
`endif
