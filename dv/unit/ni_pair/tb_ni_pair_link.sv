// Router model between two network interfaces

// The model keeps its queues in blocking order within the clock event.
/* verilator lint_off BLKSEQ */
module tb_ni_pair_link
  import bn_pkg::*;
  import bn_dv_pkg::*;
#(
    parameter string NAME = "link",
    parameter int unsigned IN_DEPTH = DEPTH_LOCAL,
    parameter int unsigned OUT_DEPTH = DEPTH_EJECT,
    parameter logic [NUM_VCS-1:0] VC_USED = '1,
    parameter longint unsigned SEED = 1
) (
    input logic clk,
    input logic rst_n,
    bn_link_if.rx up,
    bn_link_if.tx down
);

  typedef struct {
    flit_t           flit;
    longint unsigned due;
  } entry_t;

  bn_rand          rng;
  entry_t          buffer           [NUM_VCS] [$];
  longint unsigned credit_due       [NUM_VCS] [$];
  int unsigned     unadvertised     [NUM_VCS];
  int unsigned     down_credits     [NUM_VCS];
  longint unsigned cycle;
  int unsigned     hold_max;
  int unsigned     credit_delay_max;
  int unsigned     errors;
  longint unsigned flits;

  initial begin
    rng = new(SEED + 64'(plusarg_uint("seed", 1)) * 64'd31);
    hold_max = plusarg_uint("link_hold_max", 3);
    credit_delay_max = plusarg_uint("credit_delay_max", 4);
    errors = 0;
    flits = 0;
    cycle = 0;
    down.cost = '0;
    down.wake = 1'b0;
    down.sleep = 1'b0;
    up.hold = 1'b0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        buffer[v].delete();
        credit_due[v].delete();
        unadvertised[v] = VC_USED[v] ? IN_DEPTH : 0;
        down_credits[v] = 0;
      end
      up.credit  <= '0;
      up.ready   <= 1'b0;
      down.valid <= 1'b0;
      down.alive <= 1'b0;
    end else begin
      logic        [NUM_VCS-1:0] credit_out;
      int unsigned               choice     [$];

      up.ready   <= 1'b1;
      down.alive <= 1'b1;

      // Take a flit from the sender
      if (up.valid) begin
        entry_t e;
        if (!VC_USED[up.vc]) begin
          errors++;
          $display("[%0d] ERROR %s: flit on VC %0d", cycle, NAME, up.vc);
        end else if (buffer[up.vc].size() >= IN_DEPTH) begin
          errors++;
          $display("[%0d] ERROR %s: VC %0d overflow", cycle, NAME, up.vc);
        end else begin
          e.flit = up.flit;
          e.due  = cycle + 64'(rng.range(1, hold_max));
          buffer[up.vc].push_back(e);
        end
      end

      // Credits from the receiver
      for (int v = 0; v < NUM_VCS; v++) begin
        if (down.credit[v]) down_credits[v]++;
        if (down_credits[v] > OUT_DEPTH) begin
          errors++;
          $display("[%0d] ERROR %s: VC %0d receiver returned too many credits", cycle, NAME, v);
        end
      end

      // Forward one flit whose VC has a credit downstream
      choice.delete();
      for (int v = 0; v < NUM_VCS; v++) begin
        if (buffer[v].size() != 0 && buffer[v][0].due <= cycle && down_credits[v] != 0) begin
          choice.push_back(v);
        end
      end
      down.valid <= 1'b0;
      if (choice.size() != 0) begin
        int unsigned v;
        entry_t e;
        v = choice[rng.range(0, choice.size()-1)];
        e = buffer[v].pop_front();
        down_credits[v]--;
        down.valid <= 1'b1;
        down.vc <= VC_W'(v);
        down.flit <= e.flit;
        credit_due[v].push_back(cycle + 64'(rng.range(0, credit_delay_max)));
        flits++;
      end

      // Return credits to the sender, at most one per VC a cycle
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_out[v] = 1'b0;
        if (unadvertised[v] != 0) begin
          unadvertised[v]--;
          credit_out[v] = 1'b1;
        end else if (credit_due[v].size() != 0 && credit_due[v][0] <= cycle) begin
          void'(credit_due[v].pop_front());
          credit_out[v] = 1'b1;
        end
      end
      up.credit <= credit_out;
    end
  end

  function automatic bit empty();
    for (int v = 0; v < NUM_VCS; v++) begin
      if (buffer[v].size() != 0 || credit_due[v].size() != 0 || unadvertised[v] != 0) return 0;
    end
    return 1;
  endfunction

endmodule
/* verilator lint_on BLKSEQ */
