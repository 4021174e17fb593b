// Tile power controller model

module bn_pctl_model
  import bn_dv_pkg::*;
#(
    parameter int unsigned RST_LEAD = 8
) (
    input logic clk,
    input logic rst_n,
    input int unsigned index_i,
    input int unsigned seed_i,
    input logic off_req,
    output logic off_ack,
    output logic powered,
    output int unsigned off_count,
    output int unsigned on_count,
    output int unsigned abort_count,
    output int unsigned errors
);

  typedef enum logic [1:0] {
    RAIL_ON,
    RAIL_RAMP_DOWN,
    RAIL_OFF,
    RAIL_RAMP_UP
  } rail_e;

  rail_e rail;
  int unsigned reset_left;
  logic in_reset;
  int unsigned wait_left;
  int unsigned lat_min;
  int unsigned lat_max;
  bn_rand rng;

  // Take the ramp latency range and the seed
  initial begin
    lat_min = plusarg_uint("pctl_lat_min", 20);
    lat_max = plusarg_uint("pctl_lat_max", 80);
    if (lat_max < lat_min) lat_max = lat_min;
    #1;
    rng = new(
        longint'(plusarg_uint(
            "seed", 1
        )) * 64'd6_700_417 + longint'(seed_i) * 64'd97 + longint'(index_i)
    );
    rail = RAIL_ON;
    off_ack = 1'b0;
    powered = 1'b1;
    off_count = 0;
    on_count = 0;
    abort_count = 0;
    errors = 0;
  end

  // Excuse a request that a tile reset takes down. The core reset follows the pin through two
  // synchronizer flops and the sequencer's lead, and lasts up to 2 x RST_LEAD cycles after it.
  localparam int unsigned ResetWindow = 2 * RST_LEAD + 4;

  always @(posedge clk) begin
    if (!rst_n) reset_left <= ResetWindow;
    else if (reset_left != 0) reset_left <= reset_left - 1;
  end

  assign in_reset = !rst_n || reset_left != 0;

  // Follow the request through both ramps
  always @(posedge clk) begin
    if (rng != null) begin
      case (rail)
        RAIL_ON: begin
          if (off_req === 1'b1) begin
            rail <= RAIL_RAMP_DOWN;
            wait_left <= rng.range(lat_min, lat_max);
          end
        end

        // A request that falls here breaks the protocol, unless a reset took it down
        RAIL_RAMP_DOWN: begin
          if (off_req !== 1'b1) begin
            rail <= RAIL_ON;
            abort_count <= abort_count + 1;
            if (!in_reset) begin
              errors <= errors + 1;
              $display("%0t pctl %0d: ERROR off_req fell before off_ack rose", $time, index_i);
            end
          end else if (wait_left <= 1) begin
            rail <= RAIL_OFF;
            powered <= 1'b0;
            off_ack <= 1'b1;
            off_count <= off_count + 1;
          end else begin
            wait_left <= wait_left - 1;
          end
        end

        RAIL_OFF: begin
          if (off_req !== 1'b1) begin
            rail <= RAIL_RAMP_UP;
            wait_left <= rng.range(lat_min, lat_max);
          end
        end

        // Power returns before the acknowledge falls
        default: begin
          powered <= 1'b1;
          if (off_req === 1'b1 && !in_reset) begin
            errors <= errors + 1;
            $display("%0t pctl %0d: ERROR off_req rose while off_ack was high", $time, index_i);
          end
          if (wait_left <= 1) begin
            rail <= RAIL_ON;
            off_ack <= 1'b0;
            on_count <= on_count + 1;
          end else begin
            wait_left <= wait_left - 1;
          end
        end
      endcase
    end
  end

  // Four-phase rules seen from the tile side
  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(off_req))
  else $error("pctl %0d: off_req unknown", index_i);

  a_req_holds_until_ack :
  assert property (@(posedge clk) disable iff (in_reset) off_req && !off_ack |=> off_req || in_reset)
  else $error("pctl %0d: off_req fell before off_ack rose", index_i);

  a_req_low_until_ack_falls :
  assert property (@(posedge clk) disable iff (in_reset) !off_req && off_ack |=> !off_req)
  else $error("pctl %0d: off_req rose while off_ack was high", index_i);

  // The model's own side: acknowledge only what was asked
  a_ack_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(off_ack) |-> $past(off_req))
  else $error("pctl %0d: off_ack rose without off_req", index_i);

endmodule
