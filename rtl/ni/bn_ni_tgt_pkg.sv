// Target NI types

package bn_ni_tgt_pkg;
  import bn_pkg::*;

  // Outstanding requests at the slice, per direction
  localparam int unsigned RD_CTX_DEPTH = 8;
  localparam int unsigned WR_CTX_DEPTH = 8;

  // Finished writes waiting for injection
  localparam int unsigned BRSP_DEPTH = 2;

  // Read response staging, in whole bursts
  localparam int unsigned STAGE_SLOTS = 2;
  localparam int unsigned BEAT_W = $clog2(MAX_BEATS);
  localparam int unsigned STAGE_W = AXI_DATA_W + 2;

  // Request context kept until its response is injected
  typedef struct packed {
    node_t                 dst;
    logic [TAG_W-1:0]      tag;
    logic [EPOCH_W-1:0]    epoch;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    port_mask_t            adm;
    port_e                 pick;
  } ctx_t;

  // Read request as kept in the ejection buffer; the rest of the flit is never used
  typedef struct packed {
    logic                  head;
    logic                  tail;
    logic                  poison;
    pkt_e                  ptype;
    node_t                 src;
    logic [TAG_W-1:0]      tag;
    logic [EPOCH_W-1:0]    epoch;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } rd_req_t;

  // Write completion
  typedef struct packed {
    ctx_t       ctx;
    logic [1:0] resp;
  } brsp_t;

  // Write request depacketizer states
  typedef enum logic [1:0] {
    WR_HEAD = 2'd0,
    WR_DATA = 2'd1,
    WR_FILL = 2'd2
  } wr_state_e;

  // Response header from a context
  function automatic hdr_t rsp_header(input ctx_t ctx, input node_t src, input pkt_e ptype,
                                      input logic [1:0] resp);
    hdr_t hdr;
    hdr       = '0;
    hdr.ptype = ptype;
    hdr.dst   = ctx.dst;
    hdr.src   = src;
    hdr.adm   = ctx.adm;
    hdr.pick  = ctx.pick;
    hdr.tag   = ctx.tag;
    hdr.epoch = ctx.epoch;
    hdr.id    = ctx.id;
    hdr.addr  = ctx.addr;
    hdr.len   = ctx.len;
    hdr.size  = ctx.size;
    hdr.burst = ctx.burst;
    hdr.resp  = resp;
    return hdr;
  endfunction

endpackage
