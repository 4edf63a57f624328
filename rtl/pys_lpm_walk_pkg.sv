// Lookup state carried between the stages of the lookup pipeline.
package pys_lpm_walk_pkg;

  import pys_lpm_pkg::*;

  // Bitmap positions 1 to 254 can lie below a match, list slots use the low 16
  localparam int unsigned RankBitsW = 254;
  localparam int unsigned IndexMaskW = 64;  // one quarter of the child index space
  localparam int unsigned CountBits = 64;
  localparam int unsigned CountW = 7;

  typedef enum logic [1:0] {
    BEST_NONE    = 2'd0,
    BEST_DEFAULT = 2'd1,  // /0 route of the root entry
    BEST_INLINE  = 2'd2,  // next hop held in a leaf
    BEST_RESULT  = 2'd3   // entry of the result memory
  } best_e;

  typedef struct packed {
    best_e               kind;
    logic [LenW-1:0]     len;
    logic [NextHopW-1:0] value;  // next hop, or result index in the low bits
  } best_t;

  // Result rank still to be added to the best match, valid travels beside it
  typedef struct packed {
    logic [ResultIdxW-1:0] base;
    logic [RankBitsW-1:0]  below;  // prefixes of the node below the match
  } pending_t;

  typedef struct packed {
    family_e           family;
    logic [TagW-1:0]   tag;
    logic [KeyW-1:0]   key;
    node_ptr_t         next;    // code none once the walk has ended
    logic [LevelW-1:0] level;   // level of the next node
    best_t             best;
  } walk_state_t;

  // Balanced adder tree, so the depth grows with the log of the width
  function automatic logic [CountW-1:0] count_ones(input logic [CountBits-1:0] bits);
    logic [CountW-1:0] sum[CountBits];
    for (int i = 0; i < CountBits; i++) begin
      sum[i] = CountW'(bits[i]);
    end
    for (int level = 0; level < CountW - 1; level++) begin
      for (int i = 0; i < (CountBits >> (level + 1)); i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  // Result index of a pending match
  function automatic logic [ResultIdxW-1:0] pending_index(input pending_t pending);
    logic [CountBits*4-1:0] below;
    logic [ ResultIdxW-1:0] rank;
    below = (CountBits * 4)'(pending.below);
    rank = ResultIdxW'(count_ones(below[0+:CountBits])) +
        ResultIdxW'(count_ones(below[CountBits+:CountBits])) +
        (ResultIdxW'(count_ones(below[2*CountBits+:CountBits])) +
         ResultIdxW'(count_ones(below[3*CountBits+:CountBits])));
    return pending.base + rank;
  endfunction

endpackage
