// The wide definitions that the Wide clock domain chapter places in fz_pkg (Package definitions),
// for benches built against an fz_pkg that does not hold them yet. Users import each name
// explicitly, so that the same name from fz_pkg's wildcard import never makes a reference ambiguous.
package fz_wide_defs_pkg;

  localparam int WIDE_LANES = 8;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  ctrl;
  } fz_xgmii_wide_t;

  localparam fz_xgmii_wide_t XGMII_IDLE_WIDE_WORD = '{data: 64'h0707_0707_0707_0707, ctrl: 8'hFF};

endpackage
