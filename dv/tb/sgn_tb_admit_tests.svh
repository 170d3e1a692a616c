// ADMISSION RULE
// Guaranteed load admitted so that no placement goes over budget. Each Alloc-ID costs its booking amount k
// over OFFSET, and the sum stays at or below LOAD_PERCENT of GTD_BUDGET, which is the capacity left by the
// quiet windows. Every Alloc-ID keeps a window of LEAST_RANGE + 1 frames or more, and no k exceeds
// GTD_BUDGET / LARGEST_SHARE.
class sgn_admission;
  localparam int unsigned LOAD_PERCENT = 90;
  localparam int unsigned LEAST_RANGE = 2;
  localparam int unsigned LEAST_SI_MAX = LEAST_RANGE + 1;
  localparam int unsigned LARGEST_SHARE = 16;

  static function int unsigned budget(port_cfg_t cfg);
    return int'(cfg.capacity) - int'(cfg.sn_window_size) - int'(cfg.ranging_window_size);
  endfunction

  static function real limit(port_cfg_t cfg);
    return real'(LOAD_PERCENT) / 100.0 * real'(budget(cfg));
  endfunction

  static function real cost(context_t ctx, port_cfg_t cfg);
    return real'(booking_amount(ctx, cfg)) / real'(ctx.offset);
  endfunction

  // Largest ABmin whose k stays within the share of the budget
  static function int unsigned largest_ab_min(context_t ctx, port_cfg_t cfg);
    int largest;
    largest = int'(budget(cfg) / LARGEST_SHARE) - int'(cfg.overhead[ctx.profile]) -
        (ctx.reporting ? int'(cfg.report_bytes) : 0);
    largest -= largest % (1 << cfg.granule_log);
    return (largest < 1) ? 1 : largest;
  endfunction

  // Largest ABmin whose k over OFFSET fits the room, 0 when none does.
  static function int unsigned fitting_ab_min(context_t ctx, port_cfg_t cfg, real room);
    int fit;
    fit = int'($floor(room * real'(ctx.offset))) - int'(cfg.overhead[ctx.profile]) -
        (ctx.reporting ? int'(cfg.report_bytes) : 0);
    fit -= fit % (1 << cfg.granule_log);
    if (fit > int'(largest_ab_min(ctx, cfg))) fit = largest_ab_min(ctx, cfg);
    return (fit < int'(round_up_granule(cfg.min_grant, cfg.granule_log))) ? 0 : fit;
  endfunction

  static function bit timing_ok(context_t ctx);
    return ctx.si_max >= SI_W'(LEAST_SI_MAX) && ctx.range >= RANGE_W'(LEAST_RANGE);
  endfunction

  // OFFSET and RANGE for the SImax, with the window the rule asks for. A shorter SImax has no room for
  // that window, so it is raised.
  static function void draw_timing(sgn_alloc_spec spec, int unsigned si_max);
    int unsigned widest;
    int unsigned range;
    if (si_max < LEAST_SI_MAX) si_max = LEAST_SI_MAX;
    widest = (si_max - 1 < 7) ? si_max - 1 : 7;
    range = $urandom_range(widest, LEAST_RANGE);
    spec.ctx.si_max = SI_W'(si_max);
    spec.ctx.range  = RANGE_W'(range);
    spec.ctx.offset = SI_W'($urandom_range(si_max - range, 1));
  endfunction

  // Brings a drawn plan within the rule: timing first, keeping OFFSET where the window allows, then the
  // largest k, then ABmin of the costliest Alloc-IDs until the load fits. Returns the load.
  static function real conform(ref sgn_alloc_spec allocs[$], input port_cfg_t cfg);
    real load;
    foreach (allocs[i]) begin
      context_t ctx;
      ctx = allocs[i].ctx;
      if (!timing_ok(ctx)) begin
        int unsigned si_max;
        int unsigned range;
        si_max = (ctx.si_max < SI_W'(LEAST_SI_MAX)) ? LEAST_SI_MAX : int'(ctx.si_max);
        range = (ctx.range < RANGE_W'(LEAST_RANGE)) ? LEAST_RANGE : int'(ctx.range);
        ctx.si_max = SI_W'(si_max);
        ctx.range = RANGE_W'(range);
        if (int'(ctx.offset) + range > si_max) ctx.offset = SI_W'(si_max - range);
      end
      if (ctx.ab_min > largest_ab_min(ctx, cfg)) ctx.ab_min = BYTES_W'(largest_ab_min(ctx, cfg));
      allocs[i].ctx = ctx;
    end

    forever begin
      int costliest;
      real highest;
      load = 0.0;
      costliest = -1;
      highest = 0.0;
      foreach (allocs[i]) begin
        load += cost(allocs[i].ctx, cfg);
        if (allocs[i].ctx.ab_min > 1 && cost(allocs[i].ctx, cfg) > highest) begin
          highest = cost(allocs[i].ctx, cfg);
          costliest = i;
        end
      end
      if (load <= limit(cfg) || costliest < 0) break;
      allocs[costliest].ctx.ab_min = BYTES_W'(allocs[costliest].ctx.ab_min / 2);
      if (allocs[costliest].ctx.ab_min == 0) allocs[costliest].ctx.ab_min = 1;
    end
    return load;
  endfunction

  // A modify under the rule keeps SI_MAX and OFFSET, because a moved event has one candidate, and here
  // it keeps k as well, so that the guarantee tests do not depend on the re-booking that modify_rebook
  // checks. RANGE moves within the window and the ONU sometimes changes.
  static function void draw_modify(sgn_alloc_spec spec, int unsigned onu_choices[$]);
    int unsigned widest;
    widest = int'(spec.ctx.si_max) - int'(spec.ctx.offset);
    if (widest > 7) widest = 7;
    spec.ctx.range = RANGE_W'($urandom_range(widest, LEAST_RANGE));
    if (onu_choices.size() > 0 && $urandom_range(1) == 0)
      spec.ctx.onu_id = ONU_W'(onu_choices[$urandom_range(onu_choices.size() - 1)]);
  endfunction
endclass

