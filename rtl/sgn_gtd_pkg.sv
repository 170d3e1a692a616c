// Entry types of the guaranteed-phase pipeline.
package sgn_gtd_pkg;
  import sgn_pkg::*;

  localparam int unsigned EXTRA_W = OVERHEAD_W + 1;  // overhead and report field

  // Context and request fields that travel with a visited Alloc-ID to its outputs
  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    service_e service;
    logic reporting;
    logic predictive;
    logic [ONU_W-1:0] onu_id;
    logic [PROFILE_W-1:0] profile;
    logic [WEIGHT_W-1:0] weight;
    logic [SI_W-1:0] si_max;
    logic [SI_W-1:0] si_min;
    logic [SI_W-1:0] offset;
    logic [RANGE_W-1:0] range;
    logic [LOCAL_W-1:0] companion;
    logic [BYTES_W-1:0] pred_cap;
    node_service_t fixed_service;
    logic from_node;  // served from the walked SImax node, word not read
    logic node_held;  // the node was held, so its bytes are known
    logic [NODE_BYTES_W-1:0] node_bytes;  // bytes the node owns, when held
    alloc_word_t word;  // as read, request field not yet lowered
  } visited_t;

  // Surplus standing of a visit for one ledger answer
  typedef struct packed {
    logic contender;
    logic [BYTES_W-1:0] demand;  // 0 unless contender
  } standing_t;

  // A whole guaranteed request is granted exactly its bytes or refused, so both outcomes are
  // worked out before the ledger answers and the answer only picks one.
  typedef struct packed {
    visited_t visited;
    logic demand_pass;
    logic due;  // sends a guaranteed request and posts an insert
    logic lower;  // a grant lowers the request before the demand pass
    logic [BYTES_W-1:0] bytes;  // guaranteed request, 0 for a poll
    logic [BYTES_W-1:0] booking;
    logic [REPORT_W-1:0] left_granted;  // request left after a grant
    standing_t granted;
    standing_t refused;
  } post_entry_t;

  localparam int unsigned POST_ENTRY_W = $bits(post_entry_t);

  // Fixed-pass grant, written back with the word as read, the request lowered for a reporting
  // Alloc-ID and the bytes of a held node moved in
  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    logic [BYTES_W-1:0] bytes;
    alloc_word_t word;
  } lower_t;

  localparam int unsigned LOWER_W = $bits(lower_t);

  // Fields of a walked SImax node that a fixed-pass visit is served from
  typedef struct packed {
    node_service_t fixed_service;
    service_e service;
    logic [SI_W-1:0] si_max;
    logic [SI_W-1:0] offset;
    logic [RANGE_W-1:0] range;
  } node_fields_t;

  // A visit as the node lookup answered it, in scan order
  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    map_mask_t maps;
    logic held;  // the node was held, so its fields and bytes are known
    logic served;  // the node serves the visit
    node_fields_t node;
  } looked_t;

  localparam int unsigned LOOKED_W = $bits(looked_t);

  // Word of a node-served visit, with every field that the fixed pass does not use left at zero.
  // The request counts only for a reporting Alloc-ID, and a reporting fixed one asks for nothing.
  function automatic alloc_word_t node_word(input node_fields_t node);
    alloc_word_t word;
    word = '0;
    word.context_word.active = 1'b1;
    word.context_word.service = node.service;
    word.context_word.reporting = node.fixed_service.reporting;
    word.context_word.onu_id = node.fixed_service.onu_id;
    word.context_word.profile = node.fixed_service.profile;
    word.context_word.ab_min = node.fixed_service.ab_min;
    word.context_word.si_max = node.si_max;
    word.context_word.offset = node.offset;
    word.context_word.range = node.range;
    return word;
  endfunction

endpackage
