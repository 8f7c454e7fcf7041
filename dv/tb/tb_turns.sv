// Bin turn monitor: the age class that the rays of each bin turn take with their slots.
module tb_turns
  import xrt_pkg::*;
  import xrt_trav_pkg::*;
#(
    parameter int EPOCH_RAYS = 32,
    parameter int CLASSES = 8,
    parameter int SLOTS = 256
) (
    input logic        clk,
    input logic        rst_n,
    // bin buffer
    input logic        claim,
    input logic        turn_start,
    input logic        bypass,
    input logic        out_valid,
    input tag_t        out_tag,
    // traversal control decide stage
    input logic        decide_valid,
    input action_e     decide_action,
    input new_ray_t    decide_new,
    // scheduler
    input logic        push_valid,
    input sched_push_t push,
    input logic [2:0]  push_class
);

  // A released ray as it moves from the bin buffer to its slot
  typedef struct {
    longint turn;
    longint number;  // rays released before it since reset
    tag_t   tag;
  } ray_t;

  longint cycle = 0;

  // STATE

  longint turn;  // current turn, or the last ray released without one
  longint released;
  ray_t claimed[$];  // claimed, not yet out of the buffer
  ray_t leaving[$];  // out of the buffer, not yet at traversal control
  ray_t in_slot[SLOTS];
  bit slot_known[SLOTS];
  int turn_class[longint];
  int turn_rays[longint];  // rays of the turn that took a class
  bit turn_split[longint];
  bit base_known;
  int base_class;  // class of the rays released first after reset

  // TOTALS

  longint turns = 0;
  longint solo_rays = 0;  // released without a turn
  longint classed_rays = 0;
  longint shared_turns = 0;  // turns with two or more rays that took a class
  longint split_turns = 0;
  longint order_errors = 0;
  longint lost = 0;  // rays in flight at a reset

  function automatic void clear_state();
    lost += claimed.size() + leaving.size();
    claimed.delete();
    leaving.delete();
    foreach (slot_known[s]) slot_known[s] = 1'b0;
    turn_class.delete();
    turn_rays.delete();
    turn_split.delete();
    turn = -1;
    released = 0;
    base_known = 1'b0;
  endfunction

  initial clear_state();

  // The rays of one turn are released one after another, so their order is
  // kept from the claim to the decide stage. The tag guards that order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
    end else begin
      cycle++;

      if (decide_valid && decide_action == ACT_NEW) begin
        automatic int slot = int'(decide_new.slot);
        if (leaving.size() == 0) begin
          $error("TURNS new ray on slot %0d with no ray released", slot);
        end else begin
          automatic ray_t ray = leaving.pop_front();
          if (ray.tag != decide_new.tag) begin
            $error("TURNS new ray on slot %0d has tag %0h, released ray %0h", slot, decide_new.tag,
                   ray.tag);
          end
          in_slot[slot] = ray;
          slot_known[slot] = 1'b1;
        end
      end

      if (out_valid) begin
        if (claimed.size() == 0) begin
          $error("TURNS bin output with no claim");
        end else begin
          automatic ray_t ray = claimed.pop_front();
          ray.tag = out_tag;
          leaving.push_back(ray);
        end
      end

      if (claim) begin
        automatic ray_t ray;
        if (bypass || turn_start || turn < 0) begin
          turn++;
          if (bypass) solo_rays++;
          else turns++;
        end
        ray.turn = turn;
        ray.number = released;
        ray.tag = '0;
        claimed.push_back(ray);
        released++;
      end

      // Only a first push shows the class, so a ray that ends at its first
      // step is left out.
      if (push_valid && push.first) begin
        automatic int slot = int'(push.req.slot);
        automatic int cls = int'(push_class);
        if (!slot_known[slot]) begin
          $error("TURNS first push of slot %0d, which took no released ray", slot);
        end else begin
          automatic ray_t ray = in_slot[slot];
          automatic int expected;
          slot_known[slot] = 1'b0;
          classed_rays++;

          // every ray of a turn in one class
          if (!turn_class.exists(ray.turn)) begin
            turn_class[ray.turn] = cls;
            turn_rays[ray.turn] = 0;
          end else if (turn_class[ray.turn] != cls && !turn_split.exists(ray.turn)) begin
            turn_split[ray.turn] = 1'b1;
            split_turns++;
            $error("TURNS turn %0d has rays in classes %0d and %0d", ray.turn, turn_class[ray.turn],
                   cls);
          end
          turn_rays[ray.turn]++;
          if (turn_rays[ray.turn] == 2) shared_turns++;

          // the class moves on once every EPOCH_RAYS released rays
          expected = (ray.number / EPOCH_RAYS) % CLASSES;
          if (!base_known) begin
            base_class = (cls - expected + CLASSES) % CLASSES;
            base_known = 1'b1;
          end
          expected = (base_class + expected) % CLASSES;
          if (cls != expected) begin
            if (order_errors < 10) begin
              $error("TURNS ray %0d released since reset took class %0d, expected %0d", ray.number,
                     cls, expected);
            end
            order_errors++;
          end
        end
      end
    end
  end

  // REPORT

  final begin
    $display(
        "TURNS %0d turns and %0d rays without a turn, %0d rays took a class, %0d turns checked with two or more, %0d split over two classes, %0d rays out of class order, %0d lost at a reset",
        turns, solo_rays, classed_rays, shared_turns, split_turns, order_errors, lost);
    if (order_errors > 10) $error("TURNS %0d rays out of class order", order_errors);
  end

endmodule
