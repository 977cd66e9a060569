// Scheduler-internal types
package arr_sched_pkg;

  import arr_pkg::*;

  localparam int unsigned BATCH_MAX = 4;
  localparam int unsigned BATCH_COUNT_W = 3;

  // Dispatch classes
  typedef enum logic [1:0] {
    ROUTE_LOOKUP    = 2'd0,
    ROUTE_IMMEDIATE = 2'd1,
    ROUTE_PKA       = 2'd2,
    ROUTE_DRBG      = 2'd3
  } route_e;

  // Job table words, each stored with its own SECDED code
  typedef struct packed {
    logic [15:0]       desc_index;
    logic [31:0]       cookie;
    logic [ADDR_W-1:0] cq_addr;
    logic              cq_phase;
  } job_info_t;

  typedef struct packed {
    status_e     status;
    logic        soft_lifetime;
    logic [31:0] out_len;
    logic [31:0] info;
  } job_result_t;

  // Reorder link of a slot: the next job of its ring, and whether that job's CQ entry
  // follows this one's
  typedef struct packed {
    logic [JOB_W-1:0] next;
    logic             contiguous;
  } job_link_t;

  localparam int unsigned JOB_INFO_W = $bits(job_info_t);
  localparam int unsigned JOB_RESULT_W = $bits(job_result_t);
  localparam int unsigned JOB_LINK_W = $bits(job_link_t);

  typedef struct packed {
    logic [JOB_W-1:0] job;
    status_e          status;
  } immediate_t;

  // Decoded descriptor, one per allocated slot
  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [RING_W-1:0] ring;
    route_e            route;
    status_e           status;
    sa_req_t           sa_req;
    esp_job_t          esp_job;
    pka_job_t          pka_job;
    drbg_job_t         drbg_job;
    job_info_t         info;
  } decoded_t;

  // Consecutive done jobs of one ring, oldest first
  // A lost batch ends where its ring's link word failed its check
  typedef struct packed {
    logic [RING_W-1:0]               ring;
    logic [BATCH_COUNT_W-1:0]        count;
    logic [BATCH_MAX-1:0][JOB_W-1:0] jobs;
    logic                            lost;
  } batch_t;

  // One CQ write, or a batch retired without one
  typedef struct packed {
    batch_t                                       batch;
    logic [ADDR_W-1:0]                            addr;
    logic                                         no_write;
    logic                                         cq_error;
    logic [BATCH_MAX-1:0][$bits(cq_record_t)-1:0] records;
  } cq_write_t;

  typedef struct packed {
    batch_t batch;
    logic   cq_error;
    logic   dropped;
    logic   lost_info;
  } retire_item_t;

endpackage
