// Testbench package

package bn_dv_pkg;
  import bn_pkg::*;

  typedef logic [AXI_DATA_W-1:0] data_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;
  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_ID_W-1:0] id_t;

  localparam int unsigned BUS_BYTES = AXI_STRB_W;

  // Seeded generator, one per model instance so runs do not depend on scheduling
  class bn_rand;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = 64'h9e37_79b9_7f4a_7c15 ^ seed;
      void'(next());
    endfunction

    // Step a splitmix64 sequence
    function int unsigned next();
      logic [63:0] z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      z = z ^ (z >> 31);
      return z[31:0];
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + (next() % (high - low + 1));
    endfunction

    function bit percent(int unsigned pct);
      return (next() % 100) < pct;
    endfunction

    function bit permille(int unsigned pm);
      return (next() % 1000) < pm;
    endfunction

    function data_t data();
      data_t d;
      for (int i = 0; i < AXI_DATA_W / 32; i++) d[i*32+:32] = next();
      return d;
    endfunction
  endclass

  // One AXI transaction as seen at a port
  class bn_axi_txn;
    bit                    write;
    int unsigned           node;
    id_t                   id;
    addr_t                 addr;
    logic            [7:0] len;
    logic            [2:0] size;
    logic            [1:0] burst;
    logic                  lock;
    logic            [3:0] cache;
    logic            [2:0] prot;
    logic            [3:0] qos;
    data_t                 data    [$];
    strb_t                 strb    [$];
    logic            [1:0] resp    [$];
    longint unsigned       seq;
    time                   t_start;
    time                   t_end;

    function int unsigned beats();
      return int'(len) + 1;
    endfunction

    function string describe();
      string kind;
      kind = "read";
      if (write) kind = "write";
      return $sformatf(
          "%s node %0d id %0d addr %08h len %0d size %0d burst %0d",
          kind,
          node,
          id,
          addr,
          len,
          size,
          burst
      );
    endfunction
  endclass

  // Hook for the scoreboard; every model reports through the one global handle
  class bn_axi_observer;
    virtual function void slice_access(bn_axi_txn s);
    endfunction

    virtual function void init_request(bn_axi_txn t);
    endfunction

    virtual function void init_write_data_done(int unsigned node, bn_axi_txn t);
    endfunction

    virtual function void init_b(int unsigned node, id_t id, logic [1:0] resp);
    endfunction

    virtual function void init_r(int unsigned node, id_t id, data_t data, logic [1:0] resp,
                                 logic last);
    endfunction
  endclass

  bn_axi_observer observer;
  longint unsigned access_seq;
  string test_name;

  // Directed requests per initiator node, and slice holds per node
  bn_axi_txn directed_q[NUM_NODES][$];
  bit slice_hold_req[NUM_NODES];
  bit slice_hold_rsp[NUM_NODES];

  // Response holds per initiator node; a held initiator keeps BREADY or RREADY low
  bit init_hold_b[NUM_NODES];
  bit init_hold_r[NUM_NODES];

  // Slice knobs
  typedef struct {
    int unsigned rd_lat_min;
    int unsigned rd_lat_max;
    int unsigned wr_lat_min;
    int unsigned wr_lat_max;
    int unsigned aw_stall_pct;
    int unsigned w_stall_pct;
    int unsigned ar_stall_pct;
    int unsigned r_gap_pct;
    int unsigned b_gap_pct;
    bit          aw_after_w;
    int unsigned slverr_permille;
    int unsigned decerr_permille;
    bit          err_addr_enable;
    addr_t       err_addr_mask;
    addr_t       err_addr_match;
    logic [1:0]  err_addr_resp;
    int unsigned aw_depth;
    int unsigned ar_depth;
    int unsigned w_depth;
    int unsigned log_keep;
  } slice_cfg_t;

  function automatic int unsigned plusarg_uint(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic addr_t plusarg_hex(string name, addr_t fallback);
    addr_t value;
    if ($value$plusargs({name, "=%h"}, value)) return value;
    return fallback;
  endfunction

  // Apply +slice_* plusargs over a configuration
  function automatic slice_cfg_t slice_cfg_plusargs(slice_cfg_t cfg);
    slice_cfg_t c;
    c = cfg;
    c.rd_lat_min = plusarg_uint("slice_rd_lat_min", c.rd_lat_min);
    c.rd_lat_max = plusarg_uint("slice_rd_lat_max", c.rd_lat_max);
    c.wr_lat_min = plusarg_uint("slice_wr_lat_min", c.wr_lat_min);
    c.wr_lat_max = plusarg_uint("slice_wr_lat_max", c.wr_lat_max);
    c.aw_stall_pct = plusarg_uint("slice_aw_stall", c.aw_stall_pct);
    c.w_stall_pct = plusarg_uint("slice_w_stall", c.w_stall_pct);
    c.ar_stall_pct = plusarg_uint("slice_ar_stall", c.ar_stall_pct);
    c.r_gap_pct = plusarg_uint("slice_r_gap", c.r_gap_pct);
    c.b_gap_pct = plusarg_uint("slice_b_gap", c.b_gap_pct);
    c.aw_after_w = plusarg_uint("slice_aw_after_w", 32'(c.aw_after_w)) != 0;
    c.slverr_permille = plusarg_uint("slice_slverr", c.slverr_permille);
    c.decerr_permille = plusarg_uint("slice_decerr", c.decerr_permille);
    c.err_addr_enable = plusarg_uint("slice_err_addr_enable", 32'(c.err_addr_enable)) != 0;
    c.err_addr_mask = plusarg_hex("slice_err_addr_mask", c.err_addr_mask);
    c.err_addr_match = plusarg_hex("slice_err_addr_match", c.err_addr_match);
    c.err_addr_resp = 2'(plusarg_uint("slice_err_addr_resp", c.err_addr_resp));
    c.log_keep = plusarg_uint("slice_log_keep", c.log_keep);
    return c;
  endfunction

  // Byte address of one beat of a burst
  function automatic addr_t beat_addr(addr_t addr, logic [2:0] size, logic [7:0] len,
                                      logic [1:0] burst, int unsigned beat);
    addr_t bytes;
    addr_t aligned;
    addr_t span;
    addr_t lower;
    addr_t next;
    bytes   = addr_t'(1) << size;
    aligned = addr & ~(bytes - 1);
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP: begin
        span  = bytes * (addr_t'(len) + 1);
        lower = addr & ~(span - 1);
        next  = aligned + bytes * addr_t'(beat);
        if (next >= lower + span) next = next - span;
        return next;
      end
      default: begin
        if (beat == 0) return addr;
        return aligned + bytes * addr_t'(beat);
      end
    endcase
  endfunction

  // Byte lanes a beat may drive
  function automatic strb_t beat_lanes(addr_t addr, logic [2:0] size, logic [7:0] len,
                                       logic [1:0] burst, int unsigned beat);
    addr_t a;
    int unsigned bytes;
    int unsigned first;
    int unsigned stop;
    strb_t lanes;
    a     = beat_addr(addr, size, len, burst, beat);
    bytes = 1 << size;
    first = int'(a % BUS_BYTES);
    stop  = int'((a & ~addr_t'(bytes - 1)) % BUS_BYTES) + bytes;
    lanes = '0;
    for (int i = 0; i < BUS_BYTES; i++) lanes[i] = (i >= first) && (i < stop);
    return lanes;
  endfunction

  // Contents of a slice word never written, shared by the slice and the shadow memory
  function automatic data_t init_word(addr_t word_addr);
    data_t d;
    logic [31:0] h;
    h = word_addr ^ 32'h5bd1_e995;
    for (int i = 0; i < AXI_DATA_W / 32; i++) begin
      h = (h ^ (h >> 15)) * 32'h2c1b_3c6d + 32'(i);
      d[i*32+:32] = h;
    end
    return d;
  endfunction

  function automatic addr_t word_of(addr_t addr);
    return addr & ~addr_t'(BUS_BYTES - 1);
  endfunction

  function automatic data_t merge_strb(data_t old_data, data_t new_data, strb_t strb);
    data_t d;
    d = old_data;
    for (int i = 0; i < BUS_BYTES; i++) if (strb[i]) d[i*8+:8] = new_data[i*8+:8];
    return d;
  endfunction

endpackage
