// Stimulus choices, bounds and bookkeeping types of the ring proof harness
package ev_ring_pkg;

  localparam int unsigned MaxActive = 3;
  localparam int unsigned ActiveWidth = $clog2(MaxActive);
  localparam int unsigned SerialWidth = 8;
  localparam int unsigned CountWidth = 4;

  // Cycle bounds of the progress properties
  localparam int unsigned RecordDue = 8;  // job ended and no record outstanding to its record
  localparam int unsigned JobEndTaken = 4;  // job end offered to accepted
  localparam int unsigned DispatchDue = 8;  // a dispatchable entry to job or record offered
  localparam int unsigned FetchDue = 8;  // a queue in need of a descriptor to its fetch request
  localparam int unsigned AbortForwardDue = 4;  // abort in effect to job_abort_o
  localparam int unsigned AbortAckDue = 10;  // abort with nothing left to wait for to ABORT_DONE

  // A fetch error that was dispatched just before its queue was disabled still gets its
  // record, and the dispatch itself is not visible at the ports. We allow the record to
  // be offered up to this many cycles after the disable took effect.
  localparam int unsigned FetchErrorGrace = 4;

  // A fetch-error record halts its queue once its write response is taken. Fetches that
  // start in this many cycles from the response may still have been decided before the
  // halt, so they are treated as stale rather than as a fault.
  localparam int unsigned HaltGrace = 2;

  // Register writes that the host model issues
  typedef enum logic [3:0] {
    WrCtrl,
    WrEnable,
    WrPause,
    WrAbort,
    WrTail,
    WrConsume,
    WrIrqEnable,
    WrIrqClear,
    WrQueueSize,
    WrCqSize,
    WrNone
  } write_kind_e;

  // Host menu, one entry per choice value
  typedef enum logic [2:0] {
    MenuCtrl,
    MenuEnable,
    MenuPause,
    MenuAbort,
    MenuTail,
    MenuConsume,
    MenuIrq,
    MenuIdle
  } menu_e;

  // Descriptor buffer entry as the harness sees it
  typedef enum logic [1:0] {
    BufEmpty,
    BufFresh,  // must be kept until dispatched
    BufMaybe   // a disable is under way, the entry may be dispatched or dropped
  } buf_state_e;

  // Life of the outstanding job until its record starts
  typedef enum logic [1:0] {
    OutOffer,
    OutRun,
    OutEnded
  } out_phase_e;

  // Free choices, one set per cycle: anyseq inputs in the proof, $urandom in simulation
  typedef struct packed {
    menu_e       host_menu;
    logic [1:0]  host_queue;
    logic [3:0]  host_weight;
    logic        host_flag;
    logic        host_aw_late;
    logic        host_w_late;
    logic        host_b_ready;
    logic        seq_ready;
    logic        seq_end;
    logic [2:0]  seq_status;
    logic        fetch_ready;
    logic        fetch_go;
    logic        fetch_pick;
    logic        fetch_error;
    logic [15:0] fetch_payload;
    logic        cpl_ready;
    logic        cpl_go;
    logic        irq_flush;
  } choice_t;

endpackage
