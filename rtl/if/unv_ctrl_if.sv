// Controller state broadcast by the reset sequencer, and the status it waits on.
interface unv_ctrl_if;
  import unv_pkg::*;

  // SEQUENCER OUTPUTS
  logic             run;  // enabled and ready, new work may start
  logic             quiesce;  // start nothing new, finish what has started
  logic             ftl_discard;  // FTL abort in progress, drop FTL beats
  logic             clear_next;  // soft state cleared from the next cycle
  logic             clear_start_next;  // pulse, a clear starts or restarts next cycle
  logic             clear_func_next;  // with clear_next: function-level reset
  logic             clear_flr_next;  // with clear_func_next: an FLR asked for this clear
  logic             clear_nssr_next;  // with clear_func_next: an NSSR asked for this clear
  logic [GEN_W-1:0] gen;  // reset generation
  logic [      3:0] iosqes;
  logic [      3:0] iocqes;
  logic [      2:0] ams;
  logic             shutdown;  // CC.SHN set, flush when idle
  logic             admin_load;  // pulse, load the admin queue context
  logic [     11:0] aqa_asqs;
  logic [     11:0] aqa_acqs;
  logic [     63:0] asq;
  logic [     63:0] acq;
  logic [     31:0] cc;  // register images for firmware
  logic [     31:0] csts;

  // UNIT STATUS
  logic             admin_load_done;  // pulse
  logic             fw_cfs;  // firmware reports a fatal status
  logic             fetch_cfs;  // SQE read error
  logic             dma_busy;  // host reads or writes outstanding
  logic             pi_busy;  // FTL write packet started and not ended
  logic             cmd_busy;  // commands shutdown must wait for
  logic             flush_done;  // pulse, shutdown flush completed by the FTL

  modport regs(
      output run, quiesce, ftl_discard, clear_next, clear_start_next, clear_func_next, gen,
      output iosqes, iocqes, ams, shutdown,
      output clear_flr_next, clear_nssr_next, admin_load, aqa_asqs, aqa_acqs, asq, acq, cc, csts,
      input admin_load_done, fw_cfs, fetch_cfs, dma_busy, pi_busy, cmd_busy, flush_done
  );
  modport unit(
      input run, quiesce, ftl_discard, clear_next, clear_start_next, clear_func_next, gen,
      input iosqes, iocqes, ams, shutdown
  );
  modport fw(
      input run, quiesce, ftl_discard, clear_next, clear_start_next, clear_func_next, gen,
      input iosqes, iocqes, ams, shutdown,
      input clear_flr_next, clear_nssr_next, admin_load, aqa_asqs, aqa_acqs, asq, acq, cc, csts,
      output admin_load_done, fw_cfs
  );
  modport fetch(
      input run, quiesce, ftl_discard, clear_next, clear_start_next, clear_func_next, gen,
      input iosqes, iocqes, ams, shutdown,
      output fetch_cfs
  );
  modport dma(
      input run, quiesce, ftl_discard, clear_next, clear_start_next, clear_func_next, gen,
      input iosqes, iocqes, ams, shutdown,
      output dma_busy
  );
  modport pi(
      input run, quiesce, ftl_discard, clear_next, clear_start_next, clear_func_next, gen,
      input iosqes, iocqes, ams, shutdown,
      output pi_busy
  );
  modport cmd(
      input run, quiesce, ftl_discard, clear_next, clear_start_next, clear_func_next, gen,
      input iosqes, iocqes, ams, shutdown,
      input fetch_cfs, dma_busy,
      output cmd_busy, flush_done
  );
endinterface
