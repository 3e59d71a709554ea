// Slot start, slot contexts and slot release between registers, scheduler and LLR store.
interface atl_slot_if;
  import atl_pkg::*;

  // Accepted SLOT_START, one cycle
  logic start;
  logic start_ctx;
  logic start_half;

  // Both slot contexts, stable while the context is busy
  slot_ctx_t [CtxNum-1:0] ctx;

  // Occupancy
  logic [CtxNum-1:0] ctx_busy;
  logic [1:0] half_sealed;

  // Slot end, one cycle; the context and its LLR half are free from the next cycle
  logic release_valid;
  logic release_ctx;
  logic release_half;

  modport regs(
      output start, start_ctx, start_half, ctx,
      input ctx_busy, half_sealed, release_valid, release_ctx
  );

  modport sched(
      input start, start_ctx, start_half, ctx,
      output ctx_busy, release_valid, release_ctx, release_half
  );

  modport llrbuf(
      input start, start_half, release_valid, release_half,
      output half_sealed
  );

  modport reader(input ctx);
endinterface
