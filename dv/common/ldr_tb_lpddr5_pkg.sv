package ldr_tb_lpddr5_pkg;

  // CONTROLLER FAULT MODES
  typedef enum int {
    CtrlFaultNone,
    CtrlFaultLateShare,  // some reads finish after their deadline
    CtrlFaultCorrupt,  // some R beats with flipped data bits
    CtrlFaultLostWrite,  // some writes answered OKAY and never stored
    CtrlFaultErrorResp,  // some R beats and B responses answered SLVERR, the writes stored
    CtrlFaultStall,  // every response held past the deadline for a while
    CtrlFaultSlowWrites  // AW taken rarely, so a fill ends late
  } ctrl_fault_e;

endpackage
