// Shared widths, types and build parameters of the dispatch and completion engine
// Each unit uses only some of these, so unused-parameter warnings are off here.
/* verilator lint_off UNUSEDPARAM */
package adc_pkg;

  // Builds
  typedef enum logic {
    BUILD_INGRESS = 1'b0,
    BUILD_EGRESS  = 1'b1
  } build_e;

  function automatic int unsigned build_queues(build_e build);
    return (build == BUILD_EGRESS) ? 256 : 64;
  endfunction

  function automatic int unsigned build_copies(build_e build);
    return (build == BUILD_EGRESS) ? 8 : 1;
  endfunction

  // Sizes, full by default. A reduced build overrides them with defines (rtl/adc_reduced.f).
`ifndef ADC_NUM_CORES
  `define ADC_NUM_CORES 64
`endif
`ifndef ADC_THREADS_PER_CORE
  `define ADC_THREADS_PER_CORE 4
`endif
`ifndef ADC_NUM_DOMAINS
  `define ADC_NUM_DOMAINS 4096
`endif
`ifndef ADC_NUM_SEMS
  `define ADC_NUM_SEMS 64
`endif

  // Threads and cores
  localparam int unsigned NUM_CORES = `ADC_NUM_CORES;
  localparam int unsigned THREADS_PER_CORE = `ADC_THREADS_PER_CORE;
  localparam int unsigned NUM_THREADS = NUM_CORES * THREADS_PER_CORE;
  localparam int unsigned THREAD_W = $clog2(NUM_THREADS);
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned PORT_THREADS = NUM_THREADS / 2;
  localparam int unsigned PORT_THREAD_W = $clog2(PORT_THREADS);

  // Domains, sequence numbers and stamps
  localparam int unsigned NUM_DOMAINS = `ADC_NUM_DOMAINS;
  localparam int unsigned DOMAIN_W = $clog2(NUM_DOMAINS);
  localparam int unsigned DOMAIN_BANK_DEPTH = NUM_DOMAINS / 2;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned STAMP_W = 18;
  localparam int unsigned EPOCHS = 8;
  localparam int unsigned EPOCH_W = $clog2(EPOCHS);

  // Descriptor and packet fields
  localparam int unsigned DESC_W = 128;
  localparam int unsigned HANDLE_W = 32;
  localparam int unsigned LENGTH_W = 14;
  localparam int unsigned OPAQUE_W = 64;
  localparam int unsigned QUEUE_W = 8;
  localparam int unsigned MAX_COPIES = 8;
  localparam int unsigned COPY_W = $clog2(MAX_COPIES);
  localparam int unsigned NCOPIES_W = COPY_W + 1;

  // Semaphores
  localparam int unsigned NUM_SEMS = `ADC_NUM_SEMS;
  localparam int unsigned SEM_W = $clog2(NUM_SEMS);

  // Output stream
  localparam int unsigned RECORD_W = 64;
  localparam int unsigned AXIS_W = 128;
  localparam int unsigned AXIS_KEEP_W = AXIS_W / 8;

  // Registers and limits
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned WDOG_W = 20;
  localparam int unsigned STARVE_W = 8;
  localparam int unsigned CHAIN_LIMIT = 8;
  localparam int unsigned COUNTER_W = 32;

  typedef logic [THREAD_W-1:0] thread_t;
  typedef logic [DOMAIN_W-1:0] domain_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [LENGTH_W-1:0] length_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [SEM_W-1:0] sem_t;
  typedef logic [NUM_THREADS-1:0] thread_mask_t;

  // Descriptor classes
  typedef enum logic [1:0] {
    CLASS_DATA  = 2'd0,
    CLASS_CTRL  = 2'd1,
    CLASS_TIMER = 2'd2
  } class_e;

  // Descriptor, 128 bits, as seen on the input streams
  typedef struct packed {
    logic [OPAQUE_W-1:0] opaque;
    handle_t             handle;
    logic [1:0]          reserved_hi;
    length_t             length;
    logic [3:0]          reserved_lo;
    domain_t             domain;
  } desc_t;

  // Dispatch bus payload
  typedef struct packed {
    thread_t thread;
    class_e  cls;
    seq_t    seq;
    desc_t   desc;
  } dispatch_t;

  // Completion outcomes
  typedef enum logic [1:0] {
    OP_ENQUEUE  = 2'd0,
    OP_COPIES   = 2'd1,
    OP_DROP     = 2'd2,
    OP_RESERVED = 2'd3
  } op_e;

  typedef logic [MAX_COPIES-1:0][QUEUE_W-1:0] queue_list_t;

  // Completion, one per beat on each completion port
  typedef struct packed {
    queue_list_t          queues;
    logic [NCOPIES_W-1:0] copies;
    length_t              length;
    handle_t              handle;
    domain_t              retag_domain;
    logic                 retag;
    op_e                  op;
    seq_t                 seq;
    thread_t              thread;
  } completion_t;

  // Semaphore channels
  typedef enum logic {
    SEM_UNORDERED = 1'b0,
    SEM_ORDERED   = 1'b1
  } sem_mode_e;

  typedef enum logic {
    SEM_RELEASE = 1'b0,
    SEM_SKIP    = 1'b1
  } sem_op_e;

  typedef enum logic [1:0] {
    GNT_OK          = 2'd0,
    GNT_ERR_THREAD  = 2'd1,
    GNT_ERR_PARITY  = 2'd2,
    GNT_ERR_REQUEST = 2'd3
  } gnt_status_e;

  typedef struct packed {
    sem_mode_e mode;
    sem_t      sem;
    seq_t      seq;
    thread_t   thread;
  } sem_req_t;

  typedef struct packed {
    sem_op_e op;
    sem_t    sem;
    seq_t    seq;
    thread_t thread;
  } sem_rel_t;

  typedef struct packed {
    gnt_status_e status;
    sem_t        sem;
    seq_t        seq;
    thread_t     thread;
  } sem_gnt_t;

  // Output record status
  typedef enum logic [2:0] {
    REC_ENQUEUE        = 3'd0,
    REC_DROP           = 3'd1,
    REC_DROP_TIMEOUT   = 3'd2,
    REC_DROP_FLUSH     = 3'd3,
    REC_DROP_MALFORMED = 3'd4
  } rec_status_e;

  localparam int unsigned REC_STATUS_KINDS = 5;

  // Output record, 64 bits, two per beat with the lower one first
  typedef struct packed {
    logic              reserved;
    rec_status_e       status;
    logic              last;
    logic [COPY_W-1:0] copy;
    class_e            cls;
    // The field keeps the interface document's name; Verilator only renames it in its C++.
    /* verilator lint_off SYMRSVDWORD */
    queue_t            queue;
    /* verilator lint_on SYMRSVDWORD */
    length_t           length;
    handle_t           handle;
  } record_t;

  // Release handed from the tracker to the enqueue arbiter
  typedef struct packed {
    queue_list_t          queues;
    logic [NCOPIES_W-1:0] copies;
    rec_status_e          status;
    class_e               cls;
    length_t              length;
    handle_t              handle;
  } release_t;

  // Link request from the dispatcher to the tracker
  typedef struct packed {
    thread_t thread;
    domain_t domain;
    stamp_t  stamp;
    class_e  cls;
    handle_t handle;
    length_t length;
  } link_req_t;

  // Thread states kept by the tracker
  typedef enum logic [1:0] {
    THR_FREE    = 2'd0,
    THR_RUNNING = 2'd1,
    THR_DONE    = 2'd2,
    THR_QUAR    = 2'd3
  } thread_state_e;

  // Error kinds, each with its own counter and interrupt status bit
  typedef enum logic [3:0] {
    ERR_DUPLICATE      = 4'd0,
    ERR_LATE           = 4'd1,
    ERR_UNKNOWN        = 4'd2,
    ERR_WRONG_PORT     = 4'd3,
    ERR_MALFORMED      = 4'd4,
    ERR_TIMEOUT        = 4'd5,
    ERR_PARITY_DOMAIN  = 4'd6,
    ERR_PARITY_RECORD  = 4'd7,
    ERR_PARITY_CONTEXT = 4'd8,
    ERR_TAIL           = 4'd9,
    ERR_PARITY_SEM     = 4'd10,
    ERR_SEM_THREAD     = 4'd11,
    ERR_SEM_STALE      = 4'd12,
    ERR_SEM_REQUEST    = 4'd13,
    ERR_SEM_REVOKE     = 4'd14,
    ERR_FLUSH          = 4'd15
  } err_kind_e;

  localparam int unsigned ERR_KINDS = 16;

  // Error event from a unit to the error log
  typedef struct packed {
    logic        valid;
    err_kind_e   kind;
    thread_t     thread;
    logic [15:0] aux;
  } err_event_t;

  // Error log entry as read over the register interface
  typedef struct packed {
    err_kind_e   kind;
    logic [3:0]  reserved;
    thread_t     thread;
    logic [15:0] aux;
  } err_log_t;

  // Thread end event from the tracker to the semaphore and error units
  typedef enum logic [1:0] {
    END_COMPLETE = 2'd0,
    END_EXPIRE   = 2'd1,
    END_REVOKE   = 2'd2
  } end_kind_e;

  typedef struct packed {
    logic      valid;
    end_kind_e kind;
    thread_t   thread;
  } thread_end_t;

  localparam int unsigned END_SLOTS = 4;

  // Wrapped age compare of two stamps
  function automatic logic stamp_older(stamp_t a, stamp_t b);
    stamp_t diff;
    diff = a - b;
    return diff[STAMP_W-1];
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
