// =============================================================================
// blr_cover_pkg.sv : test-plan cover points as a covergroup
// =============================================================================

package blr_cover_pkg;

  import blr_pkg::*;
  import blr_tb_pkg::*;

  // The simulator returns 0 from get_coverage(), so the bins are read back
  // from the coverage data file by dv/coverage/report.py.
  class blr_plan_cover;

    bit snp_shared_seen;
    bit snp_unique_seen;
    bit snp_stash_seen;
    bit stash_pull_seen;
    bit stash_decline_seen;
    bit write_back_cancel_seen;
    bit clean_unique_data_seen;
    bit poison_delivered_seen;
    bit grant_shared_seen;
    bit retry_ack_seen;
    bit domain_reset_seen;

    covergroup plan_cg;
      snp_shared        : coverpoint snp_shared_seen        { bins hit = {1}; }
      snp_unique        : coverpoint snp_unique_seen        { bins hit = {1}; }
      snp_stash         : coverpoint snp_stash_seen         { bins hit = {1}; }
      stash_pull        : coverpoint stash_pull_seen        { bins hit = {1}; }
      stash_decline     : coverpoint stash_decline_seen     { bins hit = {1}; }
      write_back_cancel : coverpoint write_back_cancel_seen { bins hit = {1}; }
      clean_unique_data : coverpoint clean_unique_data_seen { bins hit = {1}; }
      poison_delivered  : coverpoint poison_delivered_seen  { bins hit = {1}; }
      grant_shared      : coverpoint grant_shared_seen      { bins hit = {1}; }
      retry_ack         : coverpoint retry_ack_seen         { bins hit = {1}; }
      domain_reset      : coverpoint domain_reset_seen      { bins hit = {1}; }
    endgroup

    function new();
      plan_cg = new();
    endfunction

    // Agent counts, summed as blr_env::report() sums them for its COVER lines.
    // Every test starts with one domain reset, so only a later one is a hit.
    function void sample_env(blr_env env);
      longint snp_shared = 0, snp_unique = 0, snp_stash = 0, pulls = 0, declines = 0;
      longint cancels = 0, cu_data = 0, poison = 0, grants = 0, retries = 0;

      for (int c = 0; c < CLUSTERS; c++) begin
        snp_shared += env.cl[c].snoops_seen[SNP_SHARED];
        snp_unique += env.cl[c].snoops_seen[SNP_UNIQUE];
        snp_stash  += env.cl[c].snoops_seen[SNP_STASH];
        pulls      += env.cl[c].pulls_done;
        declines   += env.cl[c].declines;
        cancels    += env.cl[c].wb_cancelled;
        cu_data    += env.cl[c].cu_data;
        poison     += env.cl[c].poison_seen;
        grants     += env.cl[c].shared_grants;
        retries    += env.cl[c].retry_acks;
      end
      retries += env.io.retry_acks;

      snp_shared_seen        = snp_shared > 0;
      snp_unique_seen        = snp_unique > 0;
      snp_stash_seen         = snp_stash > 0;
      stash_pull_seen        = pulls > 0;
      stash_decline_seen     = declines > 0;
      write_back_cancel_seen = cancels > 0;
      clean_unique_data_seen = cu_data > 0;
      poison_delivered_seen  = poison > 0;
      grant_shared_seen      = grants > 0;
      retry_ack_seen         = retries > 0;
      domain_reset_seen      = env.reset_count > 1;
      plan_cg.sample();
    endfunction

  endclass

  function automatic void sample(blr_env env);
    blr_plan_cover plan = new();
    plan.sample_env(env);
  endfunction

endpackage
