// CLOCK
localparam int unsigned CLOCK_PERIOD_PS = 2084;  // nearest whole picoseconds to 480 MHz

// FRAME ARITHMETIC
function automatic bit frame_before(input bit [FRAME_W-1:0] a, input bit [FRAME_W-1:0] b);
  return (a != b) && frame_at_or_before(a, b);
endfunction

function automatic bit [FRAME_W-1:0] frame_later(input bit [FRAME_W-1:0] a, input bit [FRAME_W-1:0] b);
  return frame_at_or_before(a, b) ? b : a;
endfunction

function automatic int unsigned slot_of(input bit [FRAME_W-1:0] frame);
  return int'(frame) % WHEEL_SLOTS;
endfunction

// STAGING WORDS
typedef bit [AXI_DATA_W-1:0] stage_words_t[STAGE_WORDS];

function automatic stage_words_t context_to_words(input context_t ctx);
  stage_words_t words;
  words[0] = {ctx.weight, ctx.profile, ctx.predictive, ctx.reporting, ctx.service, ctx.ab_min};
  words[1] = {4'd0, ctx.onu_id, ctx.ab_sur};
  words[2] = {7'd0, ctx.range, ctx.si_min, ctx.si_max};
  words[3] = {12'd0, ctx.companion, ctx.offset};
  words[4] = {14'd0, ctx.pred_cap};
  return words;
endfunction

function automatic context_t words_to_context(input stage_words_t words);
  context_t ctx;
  ctx.active     = 1'b0;
  ctx.ab_min     = words[0][17:0];
  ctx.service    = service_e'(words[0][19:18]);
  ctx.reporting  = words[0][20];
  ctx.predictive = words[0][21];
  ctx.profile    = words[0][23:22];
  ctx.weight     = words[0][31:24];
  ctx.ab_sur     = words[1][17:0];
  ctx.onu_id     = words[1][27:18];
  ctx.si_max     = words[2][10:0];
  ctx.si_min     = words[2][21:11];
  ctx.range      = words[2][24:22];
  ctx.offset     = words[3][10:0];
  ctx.companion  = words[3][19:11];
  ctx.pred_cap   = words[4][17:0];
  return ctx;
endfunction

function automatic bit [AXI_DATA_W-1:0] stage_cmd_word(input bit [1:0] op, input bit [ALLOC_W-1:0] alloc_id,
                                                     input bit [FRAME_W-1:0] target);
  return {target, 2'd0, op, alloc_id};
endfunction

// SERVICE ARITHMETIC
function automatic bit fixed_like(input context_t ctx);
  return (ctx.service == SVC_FIXED) || !ctx.reporting;
endfunction

function automatic int unsigned fixed_request_bytes(input context_t ctx, input port_cfg_t cfg);
  bit [BYTES_W-1:0] floor_bytes;
  floor_bytes = (ctx.ab_min > cfg.min_grant) ? ctx.ab_min : cfg.min_grant;
  return int'(round_up_granule(floor_bytes, cfg.granule_log));
endfunction

function automatic int unsigned booking_amount(input context_t ctx, input port_cfg_t cfg);
  return fixed_request_bytes(ctx, cfg) + int'(cfg.overhead[ctx.profile]) +
      (ctx.reporting ? int'(cfg.report_bytes) : 0);
endfunction

function automatic bit stage_params_valid(input context_t ctx);
  if (ctx.si_max < 1 || ctx.si_max > WHEEL_SLOTS) return 0;
  if (ctx.si_min < 1 || ctx.si_min > WHEEL_SLOTS) return 0;
  if (ctx.offset == 0) return 0;
  if (int'(ctx.offset) + int'(ctx.range) > int'(ctx.si_max)) return 0;
  if (ctx.ab_min == 0 || ctx.ab_min > MAX_CAPACITY) return 0;
  if (ctx.weight == 0 && (ctx.service == SVC_NON_ASSURED || ctx.service == SVC_BEST_EFFORT)) return 0;
  return 1;
endfunction

// PORT CONFIGURATION
function automatic port_cfg_t default_port_cfg();
  port_cfg_t cfg;
  cfg = '0;
  cfg.capacity = RESET_CAPACITY;
  cfg.cutoff = RESET_CUTOFF;
  cfg.deadline = RESET_DEADLINE;
  cfg.min_grant = RESET_MIN_GRANT;
  cfg.report_bytes = RESET_REPORT_BYTES;
  cfg.gtd_budget = RESET_GTD_BUDGET;
  return cfg;
endfunction

function automatic bit [AXI_ADDR_W-1:0] port_reg(input int unsigned port, input bit [7:0] offset);
  return REG_PORT_BASE + AXI_ADDR_W'(port * PORT_STRIDE) + AXI_ADDR_W'(offset);
endfunction

// RECORD TEXT
function automatic string record_text(input grant_record_t rec);
  return $sformatf("%s alloc 0x%03h onu %0d start %0d size %0d profile %0d report %0b",
                   rec.kind.name(), rec.alloc_id, rec.onu_id, rec.start, rec.size, rec.profile,
                   rec.report);
endfunction

// STAGED COMMAND
typedef struct {
  commit_op_e op;
  bit [LOCAL_W-1:0] local_index;
  context_t ctx;
  bit [FRAME_W-1:0] target;
} stage_entry_t;

// REPORT AND USAGE RECORDS
typedef struct {
  bit usage;
  bit [ALLOC_W-1:0] alloc_id;
  bit [REPORT_W-1:0] bytes;  // report only
  bit [BYTES_W-1:0] used;  // usage only
  bit [BYTES_W-1:0] idle;  // usage only
  bit [FRAME_W-1:0] frame;
} ingest_record_t;

function automatic string ingest_text(input ingest_record_t rec);
  if (rec.usage)
    return $sformatf("usage alloc 0x%03h used %0d idle %0d frame %0d", rec.alloc_id, rec.used, rec.idle, rec.frame);
  return $sformatf("report alloc 0x%03h bytes %0d frame %0d", rec.alloc_id, rec.bytes, rec.frame);
endfunction

// SURPLUS CONTENDER
// The surplus model declares it when it is built in.
`ifndef SGN_TB_ALLOC_MODEL
typedef struct {
  int unsigned local_index;
  int unsigned onu;
  int unsigned profile;
  bit reporting;
  int unsigned demand;
  int unsigned weight;
} sgn_contender_t;
`endif

// RAM AND CLOCK-ENABLE PROBES
// Every bound probe registers one counter here at time zero.
class sgn_activity_counter;
  string path;
  longint unsigned count;
  static sgn_activity_counter rams[$];
  static sgn_activity_counter gates[$];
  static bit counting;
  static longint unsigned cycles;

  function new(string path);
    this.path = path;
  endfunction

  static function void clear();
    foreach (rams[i]) rams[i].count = 0;
    foreach (gates[i]) gates[i].count = 0;
    cycles = 0;
  endfunction
endclass

// GRANT LIST
class sgn_grant_list;
  int unsigned port;
  bit [FRAME_W-1:0] frame;
  bit late;
  grant_record_t records[$];
  bit empty_marker;
  longint unsigned first_valid_cycle;  // first cycle its first beat was offered
  longint unsigned last_cycle;

  function new(int unsigned port);
    this.port = port;
  endfunction
endclass
