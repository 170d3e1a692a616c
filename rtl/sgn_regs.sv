// AXI4-Lite register file with context staging and indirect reads.
module sgn_regs
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,   // bits [1:0] ignored, lanes come from wstrb
    input  logic [           2:0] s_axi_awprot,   // protection is not checked
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [           3:0] s_axi_wstrb,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,   // bits [1:0] ignored
    input  logic [           2:0] s_axi_arprot,   // protection is not checked
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,

    // UNIT CHANNELS
    sgn_cfg_if.regs      cfg,
    sgn_tick_if.regs     tick,
    sgn_ctx_if.client    ctx_commit,
    sgn_ctx_if.client    ctx_indirect,
    sgn_commit_if.source commit,
    sgn_csr_if.master    stat_csr,
    sgn_err_if.source    err
);

  // CONSTANTS
  localparam int unsigned STROBE_W = AXI_DATA_W / 8;
  localparam int unsigned INDEX_W = 3;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned OFFSET_W = $clog2(PORT_STRIDE);
  localparam int unsigned PORT_REGION_END = 32'(REG_PORT_BASE) + NUM_PORTS * PORT_STRIDE;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_IND_BUSY = 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] OP_RESERVED = 2'd3;
  localparam logic [1:0] SPACE_RESERVED = 2'd3;

  localparam logic [OFFSET_W-1:0] OVERHEAD_LAST = PREG_OVERHEAD0 + OFFSET_W'(4 * (NUM_PROFILES - 1));
  localparam logic [AXI_ADDR_W-1:0] STAGE_WORD_LAST = REG_STAGE_WORD0 + AXI_ADDR_W'(4 * (STAGE_WORDS - 1));
  localparam logic [AXI_ADDR_W-1:0] IND_DATA_LAST = REG_IND_DATA0 + AXI_ADDR_W'(4 * (IND_WORDS - 1));

  localparam port_cfg_t PORT_CFG_RESET = '{
      enable: 1'b0,
      capacity: RESET_CAPACITY,
      granule_log: '0,
      cutoff: RESET_CUTOFF,
      deadline: RESET_DEADLINE,
      min_grant: RESET_MIN_GRANT,
      report_bytes: RESET_REPORT_BYTES,
      overhead: '0,
      gtd_budget: RESET_GTD_BUDGET,
      loop_delay: '0,
      sn_window_size: '0,
      sn_window_period: '0,
      ranging_window_size: '0,
      ranging_window_period: '0
  };

  // ADDRESS DECODE
  typedef enum logic [4:0] {
    SEL_FORWARD,  // owned by sgn_stat or not mapped, stat_csr.hit decides
    SEL_ID,
    SEL_STATUS,
    SEL_PORT_ENABLE,
    SEL_STAGE_WORD,
    SEL_STAGE_CMD,
    SEL_IND_CMD,
    SEL_IND_DATA,
    SEL_CAPACITY,
    SEL_GRANULE,
    SEL_CUTOFF,
    SEL_DEADLINE,
    SEL_MIN_GRANT,
    SEL_REPORT_BYTES,
    SEL_OVERHEAD,
    SEL_GTD_BUDGET,
    SEL_LOOP_DELAY,
    SEL_SN_WINDOW,
    SEL_SN_PERIOD,
    SEL_RANGING_WINDOW,
    SEL_RANGING_PERIOD,
    SEL_FRAME,
    SEL_STAGE,
    SEL_JOB_CYCLES
  } reg_sel_e;

  typedef struct packed {
    reg_sel_e sel;
    logic [PORT_W-1:0] port;
    logic [INDEX_W-1:0] index;  // stage word, data word or profile
    logic stat_rw;  // read-write register of sgn_stat
    logic [AXI_ADDR_W-1:0] addr;
  } reg_decode_t;

  function automatic reg_decode_t decode_address(input logic [AXI_ADDR_W-1:WORD_LSB] word_index);
    reg_decode_t result;
    logic [AXI_ADDR_W-1:0] word_addr;
    logic [AXI_ADDR_W-1:0] port_addr;
    logic [OFFSET_W-1:0] offset;

    word_addr = {word_index, WORD_LSB'(0)};
    port_addr = word_addr - REG_PORT_BASE;
    offset = port_addr[OFFSET_W-1:0];
    result = '{sel: SEL_FORWARD, port: '0, index: '0, stat_rw: 1'b0, addr: word_addr};

    if (word_addr >= REG_PORT_BASE && 32'(word_addr) < PORT_REGION_END) begin
      result.port = PORT_W'(port_addr >> OFFSET_W);
      if (offset >= PREG_OVERHEAD0 && offset <= OVERHEAD_LAST) begin
        result.sel   = SEL_OVERHEAD;
        result.index = INDEX_W'((offset - PREG_OVERHEAD0) >> WORD_LSB);
      end else begin
        case (offset)
          PREG_CAPACITY: result.sel = SEL_CAPACITY;
          PREG_GRANULE: result.sel = SEL_GRANULE;
          PREG_CUTOFF: result.sel = SEL_CUTOFF;
          PREG_DEADLINE: result.sel = SEL_DEADLINE;
          PREG_MIN_GRANT: result.sel = SEL_MIN_GRANT;
          PREG_REPORT_BYTES: result.sel = SEL_REPORT_BYTES;
          PREG_GTD_BUDGET: result.sel = SEL_GTD_BUDGET;
          PREG_LOOP_DELAY: result.sel = SEL_LOOP_DELAY;
          PREG_SN_WINDOW: result.sel = SEL_SN_WINDOW;
          PREG_SN_PERIOD: result.sel = SEL_SN_PERIOD;
          PREG_RANGING_WINDOW: result.sel = SEL_RANGING_WINDOW;
          PREG_RANGING_PERIOD: result.sel = SEL_RANGING_PERIOD;
          PREG_FRAME: result.sel = SEL_FRAME;
          PREG_STAGE: result.sel = SEL_STAGE;
          PREG_JOB_CYCLES: result.sel = SEL_JOB_CYCLES;
          PREG_ERR_ENABLE: result.stat_rw = 1'b1;
          default: ;
        endcase
      end
    end else if (word_addr >= REG_STAGE_WORD0 && word_addr <= STAGE_WORD_LAST) begin
      result.sel   = SEL_STAGE_WORD;
      result.index = INDEX_W'((word_addr - REG_STAGE_WORD0) >> WORD_LSB);
    end else if (word_addr >= REG_IND_DATA0 && word_addr <= IND_DATA_LAST) begin
      result.sel   = SEL_IND_DATA;
      result.index = INDEX_W'((word_addr - REG_IND_DATA0) >> WORD_LSB);
    end else begin
      case (word_addr)
        REG_ID: result.sel = SEL_ID;
        REG_STATUS: result.sel = SEL_STATUS;
        REG_PORT_ENABLE: result.sel = SEL_PORT_ENABLE;
        REG_STAGE_CMD: result.sel = SEL_STAGE_CMD;
        REG_IND_CMD: result.sel = SEL_IND_CMD;
        REG_IRQ_ENABLE: result.stat_rw = 1'b1;
        default: ;
      endcase
    end
    return result;
  endfunction

  // HELPERS
  function automatic logic [AXI_DATA_W-1:0] apply_strobes(input logic [AXI_DATA_W-1:0] old_value,
                                                          input logic [AXI_DATA_W-1:0] new_value,
                                                          input logic [STROBE_W-1:0] strobe);
    logic [AXI_DATA_W-1:0] result;
    for (int byte_index = 0; byte_index < STROBE_W; byte_index++) begin
      result[byte_index*8+:8] = strobe[byte_index] ? new_value[byte_index*8+:8] : old_value[byte_index*8+:8];
    end
    return result;
  endfunction

  function automatic logic alloc_in_range(input logic [ALLOC_W-1:0] alloc_id);
    return {1'b0, alloc_id} < (ALLOC_W + 1)'(NUM_ALLOCS);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AXI_DATA_W-1:0] port_value(
      input port_cfg_t settings,  // enable is PORT_ENABLE
      input reg_sel_e sel, input logic [PROFILE_W-1:0] index);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [AXI_DATA_W-1:0] result;
    case (sel)
      SEL_CAPACITY: result = AXI_DATA_W'(settings.capacity);
      SEL_GRANULE: result = AXI_DATA_W'(settings.granule_log);
      SEL_CUTOFF: result = AXI_DATA_W'(settings.cutoff);
      SEL_DEADLINE: result = AXI_DATA_W'(settings.deadline);
      SEL_MIN_GRANT: result = AXI_DATA_W'(settings.min_grant);
      SEL_REPORT_BYTES: result = AXI_DATA_W'(settings.report_bytes);
      SEL_OVERHEAD: result = AXI_DATA_W'(settings.overhead[index]);
      SEL_GTD_BUDGET: result = AXI_DATA_W'(settings.gtd_budget);
      SEL_LOOP_DELAY: result = AXI_DATA_W'(settings.loop_delay);
      SEL_SN_WINDOW: result = AXI_DATA_W'(settings.sn_window_size);
      SEL_SN_PERIOD: result = AXI_DATA_W'(settings.sn_window_period);
      SEL_RANGING_WINDOW: result = AXI_DATA_W'(settings.ranging_window_size);
      SEL_RANGING_PERIOD: result = AXI_DATA_W'(settings.ranging_window_period);
      default: result = '0;
    endcase
    return result;
  endfunction

  // STAGING WORDS
  typedef struct packed {
    logic [WEIGHT_W-1:0] weight;
    logic [PROFILE_W-1:0] profile;
    logic predictive;
    logic reporting;
    service_e service;
    logic [BYTES_W-1:0] ab_min;
  } stage_word0_t;

  typedef struct packed {
    logic [ONU_W-1:0]   onu_id;
    logic [BYTES_W-1:0] ab_sur;
  } stage_word1_t;

  typedef struct packed {
    logic [RANGE_W-1:0] range;
    logic [SI_W-1:0] si_min;
    logic [SI_W-1:0] si_max;
  } stage_word2_t;

  typedef struct packed {
    logic [LOCAL_W-1:0] companion;
    logic [SI_W-1:0] offset;
  } stage_word3_t;

  stage_word0_t stage_word0;
  stage_word1_t stage_word1;
  stage_word2_t stage_word2;
  stage_word3_t stage_word3;
  logic [BYTES_W-1:0] stage_word4;
  context_t staged_context;
  logic stage_params_valid;

  // STATE
  port_cfg_t port_cfg_q[NUM_PORTS];
  logic [NUM_PORTS-1:0][CYCLE_W-1:0] job_cycles_max;
  logic [IND_WORDS-1:0][AXI_DATA_W-1:0] ind_data;
  ind_space_e ind_space;
  logic [PORT_W-1:0] ind_port;
  logic [LOCAL_W-1:0] ind_local;
  logic [NUM_PORTS-1:0][SHADOW_CNT_W-1:0] shadow_level;
  logic [NUM_PORTS-1:0][FRAME_W-1:0] shadow_last_target;

  // WRITE CHANNEL
  typedef enum logic [2:0] {
    WRITE_IDLE,
    WRITE_EXECUTE,
    WRITE_CSR_MERGE,
    WRITE_CSR_STORE,
    WRITE_CSR_ANSWER,
    WRITE_INDIRECT,
    WRITE_RESPONSE
  } write_state_e;

  write_state_e write_state;
  logic aw_held;
  logic w_held;
  logic aw_accept;
  logic w_accept;
  logic b_accept;
  reg_decode_t write_decode;
  logic [AXI_DATA_W-1:0] write_data;
  logic [STROBE_W-1:0] write_strobe;
  logic [1:0] write_resp;

  // The handshake outputs are gated with the reset itself, so they are low from the first reset
  // cycle, before an edge has cleared the state behind them.
  assign s_axi_awready = rst_n && !aw_held;
  assign s_axi_wready = rst_n && !w_held;
  assign s_axi_bvalid = rst_n && (write_state == WRITE_RESPONSE);
  assign s_axi_bresp = write_resp;

  assign aw_accept = s_axi_awvalid && s_axi_awready;
  assign w_accept = s_axi_wvalid && s_axi_wready;
  assign b_accept = s_axi_bvalid && s_axi_bready;

  // Decode at acceptance so the execute cycle starts from registered selects.
  always_ff @(posedge clk) begin
    if (aw_accept) write_decode <= decode_address(s_axi_awaddr[AXI_ADDR_W-1:WORD_LSB]);
    if (w_accept) begin
      write_data   <= s_axi_wdata;
      write_strobe <= s_axi_wstrb;
    end
  end

  // Command fields
  logic [ALLOC_W-1:0] command_alloc;
  logic [PORT_W-1:0] command_port;
  logic [LOCAL_W-1:0] command_local;
  logic [1:0] command_op;
  logic [FRAME_W-1:0] command_target;
  logic full_strobe;

  assign command_alloc = write_data[STAGE_CMD_ALLOC_LSB+:ALLOC_W];
  assign command_port = command_alloc[LOCAL_W+:PORT_W];
  assign command_local = command_alloc[LOCAL_W-1:0];
  assign command_op = write_data[STAGE_CMD_OP_LSB+:2];
  assign command_target = write_data[STAGE_CMD_TARGET_LSB+:FRAME_W];
  assign full_strobe = &write_strobe;

  // Staging checks
  logic write_execute;
  logic command_in_range;
  logic [FRAME_W-1:0] port_list_frame;
  logic [FRAME_W-1:0] port_last_target;
  logic stage_after_list;
  logic stage_after_last;
  logic stage_full;
  logic stage_passed;
  logic stage_out_of_order;
  logic stage_params_ok;
  logic stage_accept;
  logic stage_push;
  logic stage_reject;
  logic ind_accept;
  logic ind_start;

  assign write_execute = (write_state == WRITE_EXECUTE);
  assign command_in_range = alloc_in_range(command_alloc);
  assign port_list_frame = tick.list_frame[command_port];
  assign port_last_target = shadow_last_target[command_port];

  assign stage_full = (shadow_level[command_port] == SHADOW_CNT_W'(SHADOW_DEPTH));
  assign stage_after_list = !frame_at_or_before(command_target, port_list_frame);
  assign stage_after_last = frame_at_or_before(port_last_target, command_target);
  assign stage_passed = tick.ticked[command_port] && !stage_after_list;
  assign stage_out_of_order = (shadow_level[command_port] != '0) && !stage_after_last;
  assign stage_params_ok = (command_op == COMMIT_DEACTIVATE) || stage_params_valid;
  assign stage_accept = full_strobe && (command_op != OP_RESERVED) && command_in_range && !stage_full &&
      !stage_passed && !stage_out_of_order && stage_params_ok;
  assign stage_push = write_execute && (write_decode.sel == SEL_STAGE_CMD) && stage_accept;
  assign stage_reject = write_execute && (write_decode.sel == SEL_STAGE_CMD) && !stage_accept;

  assign ind_accept = full_strobe && (command_op != SPACE_RESERVED) && command_in_range;
  assign ind_start = write_execute && (write_decode.sel == SEL_IND_CMD) && ind_accept;

  // Per-port register writes
  port_cfg_t write_settings;
  port_cfg_t write_settings_next;
  logic [PROFILE_W-1:0] write_profile;
  logic [AXI_DATA_W-1:0] write_current;
  logic [BYTES_W-1:0] write_value;
  logic write_value_valid;
  logic port_write;

  assign write_profile = write_decode.index[PROFILE_W-1:0];

  always_comb begin
    write_settings = port_cfg_q[write_decode.port];
    write_current = port_value(write_settings, write_decode.sel, write_profile);
    write_value = BYTES_W'(apply_strobes(write_current, write_data, write_strobe));
    write_settings_next = write_settings;
    write_value_valid = 1'b1;
    port_write = 1'b1;
    case (write_decode.sel)
      SEL_CAPACITY: begin
        write_settings_next.capacity = write_value;
        write_value_valid = (write_value <= BYTES_W'(MAX_CAPACITY));
      end
      SEL_GRANULE: begin
        write_settings_next.granule_log = write_value[GRANULE_LOG_W-1:0];
        write_value_valid = (write_value[GRANULE_LOG_W-1:0] <= GRANULE_LOG_W'(MAX_GRANULE_LOG));
      end
      SEL_CUTOFF: write_settings_next.cutoff = write_value[CYCLE_W-1:0];
      SEL_DEADLINE: write_settings_next.deadline = write_value[CYCLE_W-1:0];
      SEL_MIN_GRANT: write_settings_next.min_grant = write_value;
      SEL_REPORT_BYTES: write_settings_next.report_bytes = write_value[REPORT_BYTES_W-1:0];
      SEL_OVERHEAD: write_settings_next.overhead[write_profile] = write_value[OVERHEAD_W-1:0];
      SEL_GTD_BUDGET: write_settings_next.gtd_budget = write_value;
      SEL_LOOP_DELAY: write_settings_next.loop_delay = write_value[LOOP_DELAY_W-1:0];
      SEL_SN_WINDOW: write_settings_next.sn_window_size = write_value;
      SEL_SN_PERIOD: write_settings_next.sn_window_period = write_value[FRAME_W-1:0];
      SEL_RANGING_WINDOW: write_settings_next.ranging_window_size = write_value;
      SEL_RANGING_PERIOD: write_settings_next.ranging_window_period = write_value[FRAME_W-1:0];
      default: port_write = 1'b0;
    endcase
    port_write = port_write && write_execute && write_value_valid;
  end

  // Forwarded writes
  // A partial write of a read-write register of sgn_stat is a read, a merge and a write, because
  // stat_csr carries no strobes. Other forwarded writes send the data with unstrobed bytes cleared,
  // which leaves write-one-to-clear bits alone.
  logic [AXI_DATA_W-1:0] strobe_mask;
  logic write_csr_read;
  logic write_csr_write;
  logic write_csr_hit;
  logic [AXI_DATA_W-1:0] write_csr_word;
  logic [AXI_DATA_W-1:0] write_csr_merged;
  logic [AXI_DATA_W-1:0] write_csr_data;

  always_comb begin
    for (int byte_index = 0; byte_index < STROBE_W; byte_index++) begin
      strobe_mask[byte_index*8+:8] = {8{write_strobe[byte_index]}};
    end
  end

  assign write_csr_read = write_execute && (write_decode.sel == SEL_FORWARD) && write_decode.stat_rw &&
      !full_strobe;
  assign write_csr_write = (write_execute && (write_decode.sel == SEL_FORWARD) && !write_csr_read) ||
      (write_state == WRITE_CSR_STORE && write_csr_hit);
  assign write_csr_merged = apply_strobes(write_csr_word, write_data, write_strobe);
  assign write_csr_data = (write_state == WRITE_CSR_STORE) ? write_csr_merged : (write_data & strobe_mask);

  // Write sequence
  logic ind_done;
  logic [1:0] execute_resp;

  always_comb begin
    execute_resp = RESP_OKAY;
    case (write_decode.sel)
      SEL_STAGE_CMD: execute_resp = stage_accept ? RESP_OKAY : RESP_SLVERR;
      SEL_IND_CMD: execute_resp = ind_accept ? RESP_OKAY : RESP_SLVERR;
      SEL_CAPACITY, SEL_GRANULE: execute_resp = write_value_valid ? RESP_OKAY : RESP_SLVERR;
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_state <= WRITE_IDLE;
      aw_held <= 1'b0;
      w_held <= 1'b0;
      write_resp <= RESP_OKAY;
      write_csr_hit <= 1'b0;
      write_csr_word <= '0;
    end else begin
      if (aw_accept) aw_held <= 1'b1;
      if (w_accept) w_held <= 1'b1;

      case (write_state)
        WRITE_IDLE: begin
          if ((aw_held || aw_accept) && (w_held || w_accept)) write_state <= WRITE_EXECUTE;
        end
        WRITE_EXECUTE: begin
          write_resp <= execute_resp;
          if (write_csr_read) begin
            write_state <= WRITE_CSR_MERGE;
          end else if (write_csr_write) begin
            write_state <= WRITE_CSR_ANSWER;
          end else if (ind_start) begin
            write_state <= WRITE_INDIRECT;
          end else begin
            write_state <= WRITE_RESPONSE;
          end
        end
        // The read word is registered before the merge, so no path runs from the flops of
        // sgn_stat through the merge and back into them.
        WRITE_CSR_MERGE: begin
          write_csr_hit  <= stat_csr.hit;
          write_csr_word <= stat_csr.rdata;
          write_state    <= WRITE_CSR_STORE;
        end
        WRITE_CSR_STORE: begin
          write_resp  <= write_csr_hit ? RESP_OKAY : RESP_SLVERR;
          write_state <= WRITE_RESPONSE;
        end
        WRITE_CSR_ANSWER: begin
          write_resp  <= stat_csr.hit ? RESP_OKAY : RESP_SLVERR;
          write_state <= WRITE_RESPONSE;
        end
        WRITE_INDIRECT: begin
          if (ind_done) write_state <= WRITE_RESPONSE;
        end
        WRITE_RESPONSE: begin
          if (b_accept) begin
            aw_held <= 1'b0;
            w_held <= 1'b0;
            write_state <= WRITE_IDLE;
          end
        end
        default: write_state <= WRITE_IDLE;
      endcase
    end
  end

  // GLOBAL AND PER-PORT REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_cfg_q[port] <= PORT_CFG_RESET;
      end
    end else begin
      if (port_write) port_cfg_q[write_decode.port] <= write_settings_next;
      if (write_execute && write_decode.sel == SEL_PORT_ENABLE) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (write_strobe[port/8]) port_cfg_q[port].enable <= write_data[port];
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg.port_cfg[port] = port_cfg_q[port];
    end
  end

  // WINDOW TIMER RESTARTS
  // The pulses come in the cycle after the write, together with the new register value.
  logic sn_write;
  logic ranging_write;

  assign sn_write = port_write && (write_decode.sel == SEL_SN_WINDOW || write_decode.sel == SEL_SN_PERIOD);
  assign ranging_write = port_write
      && (write_decode.sel == SEL_RANGING_WINDOW || write_decode.sel == SEL_RANGING_PERIOD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.sn_restart      <= '0;
      cfg.ranging_restart <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        cfg.sn_restart[port]      <= sn_write && write_decode.port == PORT_W'(port);
        cfg.ranging_restart[port] <= ranging_write && write_decode.port == PORT_W'(port);
      end
    end
  end

  logic [AXI_DATA_W-1:0] stage_word_value;
  logic [AXI_DATA_W-1:0] stage_word_next;

  always_comb begin
    case (write_decode.index)
      3'd0: stage_word_value = AXI_DATA_W'(stage_word0);
      3'd1: stage_word_value = AXI_DATA_W'(stage_word1);
      3'd2: stage_word_value = AXI_DATA_W'(stage_word2);
      3'd3: stage_word_value = AXI_DATA_W'(stage_word3);
      default: stage_word_value = AXI_DATA_W'(stage_word4);
    endcase
    stage_word_next = apply_strobes(stage_word_value, write_data, write_strobe);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_word0 <= '0;
      stage_word1 <= '0;
      stage_word2 <= '0;
      stage_word3 <= '0;
      stage_word4 <= '0;
    end else if (write_execute && write_decode.sel == SEL_STAGE_WORD) begin
      case (write_decode.index)
        3'd0: stage_word0 <= stage_word_next;
        3'd1: stage_word1 <= stage_word1_t'(stage_word_next[$bits(stage_word1_t)-1:0]);
        3'd2: stage_word2 <= stage_word2_t'(stage_word_next[$bits(stage_word2_t)-1:0]);
        3'd3: stage_word3 <= stage_word3_t'(stage_word_next[$bits(stage_word3_t)-1:0]);
        default: stage_word4 <= stage_word_next[BYTES_W-1:0];
      endcase
    end
  end

  assign staged_context = '{
          active: 1'b0,
          service: stage_word0.service,
          reporting: stage_word0.reporting,
          predictive: stage_word0.predictive,
          onu_id: stage_word1.onu_id,
          profile: stage_word0.profile,
          ab_min: stage_word0.ab_min,
          ab_sur: stage_word1.ab_sur,
          si_max: stage_word2.si_max,
          si_min: stage_word2.si_min,
          offset: stage_word3.offset,
          range: stage_word2.range,
          weight: stage_word0.weight,
          pred_cap: stage_word4,
          companion: stage_word3.companion
      };

  // Parameter check
  // Registered one cycle behind the staging words. Writes execute at least three cycles apart, so a
  // staging command always sees the check of the words written before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_params_valid <= 1'b0;
    end else begin
      stage_params_valid <=
          (staged_context.si_max != '0) && (staged_context.si_max <= SI_W'(WHEEL_SLOTS)) &&
          (staged_context.si_min != '0) && (staged_context.si_min <= SI_W'(WHEEL_SLOTS)) &&
          (staged_context.offset != '0) &&
          ((SI_W + 1)'(staged_context.offset) + (SI_W + 1)'(staged_context.range) <=
           (SI_W + 1)'(staged_context.si_max)) &&
          (staged_context.ab_min != '0) && (staged_context.ab_min <= BYTES_W'(MAX_CAPACITY)) &&
          ((staged_context.weight != '0) ||
           (staged_context.service != SVC_NON_ASSURED && staged_context.service != SVC_BEST_EFFORT));
    end
  end

  // Job cycles maximum
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_cycles_max <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (tick.job_cycles[port] > job_cycles_max[port])
          job_cycles_max[port] <= tick.job_cycles[port];
      end
    end
  end

  // SHADOW FIFOS AND COMMIT
  // The push is registered. The context is taken live from the staging words in the push cycle,
  // which is safe because the next write cannot execute before then.
  logic push_valid;
  logic [PORT_W-1:0] push_port;
  commit_op_e push_op;
  logic [LOCAL_W-1:0] push_local;
  logic [FRAME_W-1:0] push_target;
  logic reject_valid;
  logic reject_ready;
  logic [PORT_W-1:0] reject_port;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
    end else begin
      push_valid <= stage_push;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_push) begin
      push_port <= command_port;
      push_op <= commit_op_e'(command_op);
      push_local <= command_local;
      push_target <= command_target;
    end
  end

  sgn_regs_shadow u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_port   (push_port),
      .push_op     (push_op),
      .push_local  (push_local),
      .push_target (push_target),
      .push_context(staged_context),
      .level       (shadow_level),
      .last_target (shadow_last_target),
      .port_cfg    (port_cfg_q),
      .tick        (tick),
      .ctx         (ctx_commit),
      .commit      (commit),
      .reject_valid(reject_valid),
      .reject_ready(reject_ready),
      .reject_port (reject_port)
  );

  // INDIRECT READS
  logic ind_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ind_space <= IND_CONTEXT;
    end else if (ind_start) begin
      ind_space <= ind_space_e'(command_op);
    end
  end

  always_ff @(posedge clk) begin
    if (ind_start) begin
      ind_port  <= command_port;
      ind_local <= command_local;
    end
  end

  sgn_regs_indirect u_indirect (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (cfg.init_done),
      .start      (ind_start),
      .space      (ind_space),
      .port       (ind_port),
      .local_index(ind_local),
      .busy       (ind_busy),
      .done       (ind_done),
      .data       (ind_data),
      .ctx        (ctx_indirect)
  );

  // ERRORS
  // A rejected staging command wins the cycle. A rejected modify of the same port waits one cycle so
  // that both are counted.
  err_vec_t [NUM_PORTS-1:0] err_pulse;

  assign reject_ready = !(stage_reject && command_port == reject_port);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_pulse <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        err_pulse[port] <= '0;
        err_pulse[port][ERR_COMMIT] <= (stage_reject && command_port == PORT_W'(port)) ||
            (reject_valid && reject_ready && reject_port == PORT_W'(port));
      end
    end
  end

  assign err.pulse = err_pulse;

  // READ CHANNEL
  typedef enum logic [1:0] {
    READ_IDLE,
    READ_EXECUTE,
    READ_CSR,
    READ_RESPONSE
  } read_state_e;

  read_state_e read_state;
  /* verilator lint_off UNUSEDSIGNAL */
  reg_decode_t read_decode;  // stat_rw matters to writes only
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_csr;
  logic [AXI_DATA_W-1:0] read_value;
  logic [AXI_DATA_W-1:0] read_data;
  logic [1:0] read_resp;
  logic [PORT_W-1:0] read_port;
  logic [PROFILE_W-1:0] read_profile;
  port_cfg_t read_settings;

  assign read_port = read_decode.port;
  assign read_profile = read_decode.index[PROFILE_W-1:0];

  assign s_axi_arready = rst_n && (read_state == READ_IDLE);
  assign s_axi_rvalid = rst_n && (read_state == READ_RESPONSE);
  assign s_axi_rdata = read_data;
  assign s_axi_rresp = read_resp;

  always_ff @(posedge clk) begin
    if (s_axi_arvalid && s_axi_arready)
      read_decode <= decode_address(s_axi_araddr[AXI_ADDR_W-1:WORD_LSB]);
  end

  // Writes take stat_csr first, the read waits for a free cycle.
  assign read_csr = (read_state == READ_EXECUTE) && (read_decode.sel == SEL_FORWARD) &&
      !(write_csr_read || write_csr_write);

  always_comb begin
    read_settings = port_cfg_q[read_port];
    case (read_decode.sel)
      SEL_ID: read_value = BLOCK_ID;
      SEL_STATUS: begin
        read_value = '0;
        read_value[STATUS_INIT_DONE] = cfg.init_done;
        read_value[STATUS_IND_BUSY] = ind_busy;
      end
      SEL_PORT_ENABLE: begin
        read_value = '0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          read_value[port] = port_cfg_q[port].enable;
        end
      end
      SEL_STAGE_WORD: begin
        case (read_decode.index)
          3'd0: read_value = AXI_DATA_W'(stage_word0);
          3'd1: read_value = AXI_DATA_W'(stage_word1);
          3'd2: read_value = AXI_DATA_W'(stage_word2);
          3'd3: read_value = AXI_DATA_W'(stage_word3);
          default: read_value = AXI_DATA_W'(stage_word4);
        endcase
      end
      SEL_IND_DATA: read_value = ind_data[read_decode.index];
      SEL_FRAME: read_value = AXI_DATA_W'({tick.ticked[read_port], tick.list_frame[read_port]});
      SEL_STAGE: begin
        read_value = {
          shadow_last_target[read_port], (AXI_DATA_W - FRAME_W)'(shadow_level[read_port])
        };
      end
      SEL_JOB_CYCLES: read_value = {job_cycles_max[read_port], tick.job_cycles[read_port]};
      default: read_value = port_value(read_settings, read_decode.sel, read_profile);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= READ_IDLE;
      read_data  <= '0;
      read_resp  <= RESP_OKAY;
    end else begin
      case (read_state)
        READ_IDLE: begin
          if (s_axi_arvalid && s_axi_arready) read_state <= READ_EXECUTE;
        end
        READ_EXECUTE: begin
          if (read_decode.sel != SEL_FORWARD) begin
            read_data  <= read_value;
            read_resp  <= RESP_OKAY;
            read_state <= READ_RESPONSE;
          end else if (read_csr) begin
            read_state <= READ_CSR;
          end
        end
        READ_CSR: begin
          read_data  <= stat_csr.hit ? stat_csr.rdata : '0;
          read_resp  <= stat_csr.hit ? RESP_OKAY : RESP_SLVERR;
          read_state <= READ_RESPONSE;
        end
        READ_RESPONSE: begin
          if (s_axi_rready) read_state <= READ_IDLE;
        end
        default: read_state <= READ_IDLE;
      endcase
    end
  end

  // STAT_CSR
  assign stat_csr.valid = write_csr_read || write_csr_write || read_csr;
  assign stat_csr.write = write_csr_write;
  assign stat_csr.addr = (write_csr_read || write_csr_write) ? write_decode.addr : read_decode.addr;
  assign stat_csr.wdata = write_csr_data;

endmodule
