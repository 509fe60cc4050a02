// Chunk allocation from one direction's quota, and chunk release.
interface unv_chunk_if;
  import unv_pkg::*;

  logic                   alloc_valid;
  logic                   alloc_ready;  // a chunk is granted this cycle
  logic     [CHUNK_W-1:0] alloc_chunk;
  logic                   free_valid;
  unv_dir_e               free_dir;
  logic     [CHUNK_W-1:0] free_chunk;

  modport client(
      output alloc_valid, free_valid, free_dir, free_chunk,
      input alloc_ready, alloc_chunk
  );
  modport buf_(
      input alloc_valid, free_valid, free_dir, free_chunk,
      output alloc_ready, alloc_chunk
  );
endinterface
