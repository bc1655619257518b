// Types that cross between the front end, the compression path and the memory side
package rga_top_pkg;
  import rga_pkg::*;

  // One read or fill job: the dispatcher's request, what the decoder needs
  // and the slab, which the error path needs to find the check bytes
  typedef struct packed {
    rga_chan_pkg::disp_req_t disp;
    rga_lzd_pkg::lzd_job_t   decode;
    rga_integ_pkg::rd_slab_t slab;
  } top_read_req_t;

endpackage
