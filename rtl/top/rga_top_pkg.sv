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

  // Uncorrectable segment after its retry, from the error path to the
  // front end, which finds the page by the job's tag or fill frame and
  // asks the hazard table to poison the map entry if it still points here
  typedef struct packed {
    rga_pkg::read_tag_t tag;
    rga_lzd_pkg::lzd_kind_e kind;
    rga_pkg::frame_t frame;
    rga_pkg::sub_t sub;
    rga_pkg::stripe_addr_t start_stripe;
  } top_poison_t;

endpackage
