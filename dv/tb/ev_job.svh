// One job as software submits it

class ev_job;
  // Descriptor fields
  rand bit [7:0] opcode;
  rand bit [7:0] lg_t;
  bit [7:0] flags;
  bit [7:0] solve_limit;
  rand bit [15:0] n;
  bit [15:0] delta_index;
  bit [31:0] tag;
  rand bit [31:0] shard_bytes;
  bit [63:0] ptr_list_addr;
  bit [63:0] status_addr;
  bit [63:0] delta_addr;
  bit [7:0] reserved[ev_pkg::DescBytes-8'h28];

  // Shard-pointer list contents in list order, bit 0 clear, and the erased marks
  bit [63:0] shard_addr[];
  bit erased[];

  // Placement
  int queue = -1;
  int ring_index = -1;
  string name = "job";

  // Expected outcome, filled by the job model
  ev_job_expect prediction;

  // The stripe before erasure in code position order, when the test built it. The model
  // then takes a RECOVER's output from it instead of decoding.
  ev_stripe_t known_stripe;

  // What the scoreboard saw of the job
  bit started;
  bit shard_write_issued;
  bit status_written;
  bit done;
  bit forgotten;
  bit may_stay;
  longint unsigned first_read_cycle;
  longint unsigned last_write_cycle;
  longint unsigned status_first_cycle;
  longint unsigned record_cycle;
  longint unsigned submit_cycle;
  longint unsigned written_bytes;
  longint unsigned wrong_bytes;
  ev_pkg::cpl_t record;
  ev_pkg::cpl_status_e seen_status;

  // Random ENCODE shapes of a few kilobytes
  constraint shape_c {
    opcode == ev_pkg::OpEncode;
    lg_t inside {[0 : 5]};
    n >= (16'd2 << lg_t);
    n <= 16'd96;
    shard_bytes inside {[2 : 1024]};
    shard_bytes[0] == 1'b0;
  }

  function new(string name = "job");
    this.name = name;
    opcode = ev_pkg::OpEncode;
    flags = 8'(1 << ev_pkg::DescFlagStatusEn);
    delta_index = 0;
    solve_limit = 0;
    foreach (reserved[i]) reserved[i] = 0;
  endfunction

  function int unsigned t();
    return 1 << lg_t;
  endfunction

  function int unsigned k();
    return int'(n) - t();
  endfunction

  function int unsigned symbols();
    return shard_bytes / 2;
  endfunction

  // List index to code position and back
  function int unsigned position_of(int unsigned list_index);
    return (list_index < k()) ? list_index + t() : list_index - k();
  endfunction

  function int unsigned list_index_of(int unsigned position);
    return (position < t()) ? position + k() : position - t();
  endfunction

  function bit is_parity(int unsigned list_index);
    return list_index >= k();
  endfunction

  function bit status_enabled();
    return flags[ev_pkg::DescFlagStatusEn];
  endfunction

  function int unsigned erased_count();
    int unsigned count = 0;
    foreach (erased[i]) count += erased[i];
    return count;
  endfunction

  // Descriptor image, 64 bytes little-endian
  function void to_bytes(ref byte unsigned image[$]);
    image.delete();
    image.push_back(opcode);
    image.push_back(lg_t);
    image.push_back(flags);
    image.push_back(solve_limit);
    for (int i = 0; i < 2; i++) image.push_back(n[i*8+:8]);
    for (int i = 0; i < 2; i++) image.push_back(delta_index[i*8+:8]);
    for (int i = 0; i < 4; i++) image.push_back(tag[i*8+:8]);
    for (int i = 0; i < 4; i++) image.push_back(shard_bytes[i*8+:8]);
    for (int i = 0; i < 8; i++) image.push_back(ptr_list_addr[i*8+:8]);
    for (int i = 0; i < 8; i++) image.push_back(status_addr[i*8+:8]);
    for (int i = 0; i < 8; i++) image.push_back(delta_addr[i*8+:8]);
    foreach (reserved[i]) image.push_back(reserved[i]);
  endfunction

  function string describe();
    return $sformatf(
        "%s q%0d slot %0d tag 0x%08h op %0d (%0d, %0d) %0d bytes",
        name,
        queue,
        ring_index,
        tag,
        opcode,
        n,
        int'(n) - int'(t()),
        shard_bytes
    );
  endfunction
endclass
