// Operation kinds shared by the stages of the state pipe.
package gl_coh_pkg;

  typedef enum logic [2:0] {
    OpSnoop,
    OpFill,  // first pass: victim out, new tag, fill write queued
    OpFillDone,  // second pass: new state once the data has landed
    OpUpgrade,  // Comp: S or O to M
    OpOwed,  // owed snoop data to a snoop data buffer line
    OpStore,  // write permission for a store buffer entry
    OpAmo,  // atomic unit: LR, SC, AMO, CBO or a walk step
    OpWbGo  // WbGo of a WriteClean: read the way, M to E or O to S
  } gl_coh_op_e;

endpackage
