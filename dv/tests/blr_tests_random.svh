// =============================================================================
// blr_tests_random.svh : constrained-random tests on fixed seeds
// =============================================================================

class blr_test_random extends blr_test;

  int unsigned resets = 0;

  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets    = 4;
    cfg.c_ways    = 2;
    cfg.lines     = 96;
    cfg.ops       = 3000;
    cfg.c_max_out = 4;
  endfunction

  // Hot lines spread over every slice, some sharing cluster sets
  function void make_pool();
    line_addr_t la = 42'h2_0000 + line_addr_t'(urand(0, 4095)) * 64;
    for (int i = 0; i < cfg.lines; i++) begin
      env.io.pool.push_back(la);
      for (int c = 0; c < CLUSTERS; c++) env.cl[c].pool.push_back(la);
      la += line_addr_t'(urand(1, 3));
    end
  endfunction

  task traffic(longint ops);
    longint target = total_completed() + ops;
    for (int c = 0; c < CLUSTERS; c++) env.cl[c].mode = blr_cluster::MODE_RANDOM;
    env.io.active = 1;
    while (total_completed() < target) env.cycles(100);
  endtask

  virtual task body();
    start();
    make_pool();
    for (int r = 0; r <= resets; r++) begin
      traffic(cfg.ops / (resets + 1));
      if (r < resets) begin
        env.reset_domain(urand(2, 10));
        env.wait_ready();
      end
    end
    env.final_check();
  endtask

endclass

class blr_test_smoke extends blr_test_random;
  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.ops = 800;
  endfunction
endclass

class blr_test_random_bp extends blr_test_random;
  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.bp_pm      = 400;
    cfg.jitter     = 12;
    cfg.ready_pm   = 400;
    cfg.mem_jitter = 80;
  endfunction
endclass

class blr_test_random_evict extends blr_test_random;
  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.evict_notice = 1;
  endfunction
endclass

class blr_test_random_err extends blr_test_random;
  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.poison_pm = 20;
    cfg.rerr_pm   = 10;
    cfg.berr_pm   = 5;
  endfunction
endclass

class blr_test_random_reset extends blr_test_random;
  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    resets = 2;
  endfunction
endclass

class blr_test_random_hash1 extends blr_test_random;
  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.hash_mode = 1;
  endfunction
endclass
