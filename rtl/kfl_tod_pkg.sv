package kfl_tod_pkg;

  // time scale widths
  localparam int unsigned TodTickW = 32;
  localparam int unsigned TodFracW = 52;
  localparam int unsigned TodFineW = 4;
  localparam int unsigned TodWordW = 48;
  localparam int unsigned TodPhaseW = 8;

  typedef struct packed {
    logic [TodTickW-1:0] tps;
    logic [TodTickW-1:0] pps_width;
    logic sec_load;
    logic [TodTickW-1:0] sec_value;
    logic [TodTickW-1:0] sec_keep;
    logic step;
    logic [TodTickW-1:0] step_ticks;
    logic [TodFineW-1:0] step_fine;
    logic slew_start;
    logic slew_stop;
    logic [TodTickW-1:0] slew_ticks;
  } kfl_tod_ctrl_t;

  // frac is the top of the fraction that goes with ticks, in 2^-8 tick
  typedef struct packed {
    logic [TodTickW-1:0] sec;
    logic [TodTickW-1:0] ticks;
    logic [TodPhaseW-1:0] frac;
    logic slew_active;
  } kfl_tod_stat_t;

endpackage
