interface bz_tb_if
  import bz_pkg::*;
(
    input logic clk
);

  logic                    rst_n;
  logic                    fe_valid;
  logic                    fe_first;
  logic            [191:0] fe_data;
  logic                    fc_valid;
  logic            [  7:0] fc_data;
  logic                    cal_pulse;
  logic                    scl;
  logic                    sda_master;
  logic                    sda_oe;
  logic                    sda_line;
  logic            [  2:0] i2c_addr;
  logic                    trig_valid;
  logic                    trig_first;
  logic            [ 31:0] trig_data;
  logic                    ro_valid;
  logic                    ro_ready;
  logic                    ro_first;
  logic                    ro_last;
  logic            [ 31:0] ro_data;
  longint unsigned         cycle;
  // a recovery in effect, by scope: the scope's reset lines voted low, the hard reset's not
  logic  [NumScopes-1:0]   recovery;
  // a store's sweep completed a round, by store
  logic  [NumStores-1:0]   round;

  // open-drain sda, the target only pulls low
  assign sda_line = sda_master & ~sda_oe;

endinterface
