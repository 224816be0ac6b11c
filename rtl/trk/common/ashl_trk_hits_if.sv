// Hit maps from the stub former to the matcher, and stub list read-out to the combination builder
interface ashl_trk_hits_if;
  import ashl_trk_pkg::*;

  // Frozen hit maps of one crossing, a one-cycle strobe at T0 + 6
  logic                                         valid;
  trk_ctx_t                                     ctx;
  logic        [NUM_LAYERS-1:0][  NUM_SS-1:0]   hits;

  // List read-out of the copy named by the reader, rd_valid while it reads
  logic                                         rd_valid;
  logic        [    COPY_W-1:0]                 rd_copy;
  logic        [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] rd_count;
  stub_entry_t [NUM_LAYERS-1:0][LIST_DEPTH-1:0] rd_entry;

  modport src(output valid, ctx, hits, rd_count, rd_entry, input rd_valid, rd_copy);
  modport match(input valid, ctx, hits);
  modport comb(output rd_valid, rd_copy, input rd_count, rd_entry);
  modport mon(input valid, ctx, hits, rd_valid, rd_copy, rd_count, rd_entry);
endinterface
