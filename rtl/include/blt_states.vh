// Control state encodings shared by units, registers and checkers

// SUPERVISOR
localparam integer SUP_STATE_W    = 3;
localparam [2:0]   SUP_IDLE       = 3'd0;
localparam [2:0]   SUP_TRAIN      = 3'd1;
localparam [2:0]   SUP_LOCAL_DONE = 3'd2;
localparam [2:0]   SUP_WAIT       = 3'd3;
localparam [2:0]   SUP_MISSION    = 3'd4;
localparam [2:0]   SUP_FAILED     = 3'd5;

// RESTART CAUSE (last cause, status register)
localparam integer CAUSE_W        = 3;
localparam [2:0]   CAUSE_NONE     = 3'd0;
localparam [2:0]   CAUSE_REQ_FAIL = 3'd1;
localparam [2:0]   CAUSE_NO_LOCK  = 3'd2;             // lock not acquired in time
localparam [2:0]   CAUSE_LOCK_LOSS= 3'd3;
localparam [2:0]   CAUSE_TIMER    = 3'd4;             // training or local-done timer
localparam [2:0]   CAUSE_SOFTWARE = 3'd5;
localparam [2:0]   CAUSE_TX_RESET = 3'd6;
localparam [2:0]   CAUSE_PARTNER  = 3'd7;             // partner ready fell, or PCS link fault

// REQUEST ENGINE
localparam integer REQ_STATE_W    = 3;
localparam [2:0]   REQ_ST_IDLE    = 3'd0;
localparam [2:0]   REQ_ST_BLIND   = 3'd1;             // recovery preset sent without status
localparam [2:0]   REQ_ST_INIT    = 3'd2;             // initial hold
localparam [2:0]   REQ_ST_READY   = 3'd3;             // accepts a command
localparam [2:0]   REQ_ST_SEND    = 3'd4;             // request level out, wait for status
localparam [2:0]   REQ_ST_HOLD    = 3'd5;             // hold out, wait for not updated

// COMMAND TYPE (request engine input)
localparam [1:0]   CMD_INC        = 2'd1;
localparam [1:0]   CMD_DEC        = 2'd2;
localparam [1:0]   CMD_PRESET     = 2'd3;

// TIMER UNITS
localparam integer SLOT_CYCLES    = 12;               // one frame slot in receive cycles
localparam integer TIMER_W        = 16;

// EYE MONITOR
localparam integer EYE_CODE_W     = 7;                // signed threshold code
localparam integer EYE_HEIGHT_W   = 8;
localparam integer EYE_FIG_W      = 24;               // closed-eye figure
localparam integer EYE_GROUPS     = 14;               // lane groups of 8
localparam integer EYE_GROUP_LANES= 8;
localparam integer EYE_SEARCH_STEPS = 7;
localparam integer EYE_DWELL_GAP  = 8;                // drain cycles between dwells
localparam integer EYE_EXP_MIN    = 10;
localparam integer EYE_EXP_MAX    = 20;

// HILL CLIMBER
localparam [1:0]   HCL_RUNNING    = 2'd0;
localparam [1:0]   HCL_CONVERGED  = 2'd1;
localparam [1:0]   HCL_WIN_BUDGET = 2'd2;
localparam [1:0]   HCL_HS_BUDGET  = 2'd3;
localparam integer HCL_START_STEP = 2;
localparam integer EYE_CLOSED_OFFSET = 4;             // closed-eye dwells beyond the edges found
localparam integer TRAIN_TIMER_UNIT_LOG2 = 14;        // training timer counts units of 16,384 slots
