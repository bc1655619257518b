// Map request queue between the hazard table's stage A and rga_map. Stage A
// may hold a read and an op in one cycle, and the map takes one request a
// cycle, so both lanes are pushed here in page order (read first) and the
// head is offered to the map until taken. An empty queue passes stage A
// through in the same cycle. The room output is a credit for
// the hazard table: it covers what is already at stage A and what is placed
// in this cycle.
module rga_top_front_mapq
  import rga_pkg::*;
  import rga_map_pkg::*;
  import rga_top_front_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     read_mapq_push,
    input  map_req_t read_mapq_req,
    input  logic     op_mapq_push,
    input  map_req_t op_mapq_req,
    output logic     mapq_haz_room,
    output logic     mapq_map_valid,
    input  logic     map_mapq_ready,
    output map_req_t mapq_map_req,
    output logic     mapq_top_empty
);

  localparam int unsigned INDEX_WIDTH = $clog2(MAP_QUEUE_DEPTH);
  localparam int unsigned COUNT_WIDTH = $clog2(MAP_QUEUE_DEPTH + 1);

  typedef logic [INDEX_WIDTH-1:0] index_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  map_req_t slots_q[MAP_QUEUE_DEPTH];
  index_t head_q;
  index_t tail_q;
  count_t count_q;
  logic direct;
  logic pop;
  logic taken_direct;
  logic store_read;
  logic store_op;
  count_t stores;

  // An empty queue offers stage A to the map in the same cycle
  assign direct = (count_q == '0);
  assign mapq_map_valid = !direct || read_mapq_push || op_mapq_push;
  assign mapq_map_req = !direct ? slots_q[head_q] : (read_mapq_push ? read_mapq_req : op_mapq_req);
  assign pop = mapq_map_valid && map_mapq_ready;
  assign taken_direct = direct && pop;

  assign store_read = read_mapq_push && !taken_direct;
  assign store_op = op_mapq_push && !(taken_direct && !read_mapq_push);
  assign stores = count_t'(store_read) + count_t'(store_op);

  assign mapq_top_empty = direct;
  assign mapq_haz_room = (count_q <= count_t'(MAP_QUEUE_DEPTH - MAP_QUEUE_RESERVE));

  // Storage, read lane first
  always_ff @(posedge clk) begin
    if (store_read) begin
      slots_q[tail_q] <= read_mapq_req;
    end
    if (store_op) begin
      slots_q[tail_q+index_t'(store_read)] <= op_mapq_req;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop && !direct) begin
        head_q <= head_q + 1'b1;
      end
      tail_q  <= tail_q + index_t'(stores);
      count_q <= count_q + stores - count_t'(pop && !direct);
    end
  end

endmodule
