// Stage A op select of the map cache, with the MSHR and write-back matches
module rga_map_select
  import rga_pkg::*;
  import rga_map_pkg::*;
#(
    parameter int unsigned SET_BITS = 8
) (
    input  logic                              map_select_replay_go,
    input  map_req_t                          map_select_replay_req,
    input  logic                              map_select_install_go,
    input  line_number_t                      map_select_install_line,
    input  mshr_t                             map_select_install_mshr,
    input  logic                              map_select_scan_go,
    input  logic           [    SET_BITS-1:0] map_select_scan_set,
    input  map_scan_mode_e                    map_select_scan_mode,
    input  map_req_t                          map_select_request,
    input  logic           [   MAP_MSHRS-1:0] map_select_mshr_valid_q,
    input  line_number_t   [   MAP_MSHRS-1:0] map_select_mshr_line_q,
    input  logic           [MAP_WB_DEPTH-1:0] map_select_wb_valid,
    input  logic           [MAP_WB_DEPTH-1:0] map_select_wb_full,
    input  logic           [MAP_WB_DEPTH-1:0] map_select_wb_ghost,
    input  line_number_t   [MAP_WB_DEPTH-1:0] map_select_wb_line,
    input  logic                              map_select_alloc_b,
    input  mshr_t                             map_select_alloc_mshr_b,
    input  line_number_t                      map_select_alloc_line_b,
    output map_op_b_t                         select_map_op_a,
    output line_number_t                      select_map_line_a
);

  logic [MAP_MSHRS-1:0] mshr_hits;
  logic [MAP_WB_DEPTH-1:0] wb_hits;
  map_op_b_t op;
  line_number_t line;

  always_comb begin
    op = '0;
    if (map_select_replay_go) begin
      op.source = MAP_SOURCE_REPLAY;
      op.req = map_select_replay_req;
      op.writes = (map_select_replay_req.op != MAP_OP_LOOKUP);
    end else if (map_select_install_go) begin
      op.source = MAP_SOURCE_INSTALL;
      op.req.page = {map_select_install_line, ENTRY_INDEX_WIDTH'(0)};
      op.writes = 1'b1;
      op.install_mshr = map_select_install_mshr;
    end else if (map_select_scan_go) begin
      op.source = MAP_SOURCE_SCAN;
      op.req.op = MAP_OP_LOOKUP;
      op.req.page = page_t'({map_select_scan_set, ENTRY_INDEX_WIDTH'(0)});
      op.writes = 1'b1;
      op.scan_mode = map_select_scan_mode;
    end else begin
      op.source = MAP_SOURCE_REQUEST;
      op.req = map_select_request;
      op.writes = (map_select_request.op != MAP_OP_LOOKUP);
    end
    line = op.req.page[PAGE_WIDTH-1:ENTRY_INDEX_WIDTH];

    // A line with an MSHR keeps its requests in order behind it
    for (int mshr = 0; mshr < MAP_MSHRS; mshr++) begin
      mshr_hits[mshr] = map_select_mshr_valid_q[mshr] && (map_select_mshr_line_q[mshr] == line);
    end
    for (int entry = 0; entry < MAP_WB_DEPTH; entry++) begin
      wb_hits[entry] = map_select_wb_valid[entry] && map_select_wb_full[entry] &&
          !map_select_wb_ghost[entry] && (map_select_wb_line[entry] == line);
    end
    for (int mshr = MAP_MSHRS - 1; mshr >= 0; mshr--) begin
      if (mshr_hits[mshr]) begin
        op.match_mshr = mshr_t'(mshr);
      end
    end
    for (int entry = MAP_WB_DEPTH - 1; entry >= 0; entry--) begin
      if (wb_hits[entry]) begin
        op.wb_match_index = wb_index_t'(entry);
      end
    end
    op.mshr_match = (op.source == MAP_SOURCE_REQUEST) && (|mshr_hits);
    op.wb_match   = |wb_hits;

    // The MSHR allocated by the request now in B is not registered yet
    if ((op.source == MAP_SOURCE_REQUEST) && map_select_alloc_b &&
        (map_select_alloc_line_b == line)) begin
      op.mshr_match = 1'b1;
      op.match_mshr = map_select_alloc_mshr_b;
    end
  end

  assign select_map_op_a   = op;
  assign select_map_line_a = line;

endmodule
