// Types that cross between the front end, the compression path and the memory side
package rga_top_pkg;
  import rga_pkg::*;

  // One read or fill job: the dispatcher's request and what the decoder needs
  typedef struct packed {
    rga_chan_pkg::disp_req_t disp;
    rga_lzd_pkg::lzd_job_t   decode;
  } top_read_req_t;

endpackage
