// Host front-end types: requests toward the hazard table and their completions
package rga_host_pkg;

  import rga_pkg::*;

  localparam int unsigned AXI_LEN_WIDTH = 8;
  localparam int unsigned AXI_SIZE_WIDTH = 3;
  localparam int unsigned AXI_BURST_WIDTH = 2;
  localparam logic [AXI_SIZE_WIDTH-1:0] AXI_SIZE_LINE = 3'd6;
  localparam logic [AXI_BURST_WIDTH-1:0] AXI_BURST_RESERVED = 2'b11;
  localparam int unsigned AXI_ID_COUNT = 1 << AXI_ID_WIDTH;
  localparam int unsigned CAPACITY_WIDTH = 32;

  // Issue picker groups and queue depths
  localparam int unsigned PICK_GROUP = 16;
  localparam int unsigned READ_REQ_DEPTH = 4;
  localparam int unsigned RESP_DEPTH = 4;

  // Write sequence numbers order joined writes against waiting reads
  localparam int unsigned WRITE_SEQ_WIDTH = WRITE_TAG_WIDTH + 2;

  typedef logic [AXI_LEN_WIDTH-1:0] axi_len_t;
  typedef logic [CAPACITY_WIDTH-1:0] capacity_t;
  typedef logic [WRITE_SEQ_WIDTH-1:0] write_seq_t;

  // Front end to hazard table, one per accepted legal request
  typedef struct packed {
    page_t page;
    line_t line;
    read_tag_t tag;
  } host_read_req_t;

  typedef struct packed {
    page_t page;
    line_t line;
    write_tag_t tag;
    line_mask_t strb;
  } host_write_req_t;

  // Frame bytes of a read at its place in page order. With done set no
  // decoded line follows and bytes outside the mask read as zero.
  typedef struct packed {
    read_tag_t tag;
    line_data_t data;
    line_mask_t mask;
    logic done;
    logic error;
  } host_read_frame_t;

  typedef struct packed {
    write_tag_t tag;
    axi_resp_e  resp;
  } host_write_done_t;

endpackage
