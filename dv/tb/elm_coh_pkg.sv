// elm_coh_pkg: state shared by the coherence testbench parts (testbench only). The coherence
// probe (bound into elm_core) publishes, every cycle, one line per D-cache or I-cache line
// state that a timed snoop can aim at (hint_*); the snoop BFM reads them. The snoop BFM, as the
// second agent, reports each of its memory writes (agent_wr_*); the memory checker (bound into
// elm_core) applies them to its model in time order. The checker publishes the lines it holds
// expected bytes of (final_lines) and the expected bytes (exp_byte); the testbench cleans those
// lines through the snoop BFM at the end of the test and compares the memory image with them.
package elm_coh_pkg;

  typedef logic [elm_pkg::AxiAddrW-1:6] line_t;

  // Line states a timed snoop aims at (one hint each)
  typedef enum int {
    HintRefillUnsent,  // D-cache MSHR allocated, read not yet sent
    HintRefillWait,    // refill read sent, beats owed
    HintRefillFwd,     // refill that forwarded a beat to a load, beats still owed or just done
    HintWriteBack,     // line in the write-back buffer
    HintReserved,      // LR reservation
    HintMergeBuf,      // committed store in the merge buffer
    HintStoreQueue,    // store with its address in the store queue
    HintIcFetch,       // I-cache miss being fetched
    HintPfQueue,       // line at the head of the D-cache prefetch queue (not yet allocated)
    HintPfRefill,      // refill read of a prefetch sent, beats owed
    HintRefillNoBeat,  // D-cache refill read sent, no beat in yet
    HintRefillPartial, // D-cache refill read sent, some beats in, not all
    HintNum
  } hint_e;

  bit hint_valid[HintNum];
  line_t hint_line[HintNum];

  // Agent region (lines the second agent writes): [agent_lo, agent_hi) byte addresses
  bit agent_on = 1'b0;
  longint unsigned agent_lo = 0;
  longint unsigned agent_hi = 0;

  // Agent writes to memory, in order: time, line, 64 bytes, byte enables
  typedef struct {
    time         t;
    line_t       line;
    logic [511:0] data;
    logic [63:0] be;
  } agent_wr_t;
  agent_wr_t agent_wr_q[$];

  // Memory checker results
  bit checker_on = 1'b0;  // the checker is bound and enabled (+coh_check)
  string end_reason = "";  // verdict of the checker ("" = no error so far)
  line_t final_lines[$];  // lines with expected bytes (cleaned before the final image check)
  byte unsigned exp_byte[longint unsigned];  // expected final byte per address

  function automatic bit in_agent(input longint unsigned addr);
    return agent_on && (addr >= agent_lo) && (addr < agent_hi);
  endfunction

endpackage
