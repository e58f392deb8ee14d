// Row layouts and pipeline records of the event lane.
package atr_ctx_pkg;

  import atr_pkg::*;

  localparam int unsigned WbEntries = 4;  // write-buffer rows per bank and table

  // FLOW_CC ROW
  // Fields above gap are modified in the first modify stage, gap and rate in the rate path.
  typedef struct packed {
    logic                                 live;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]                  gen;
    logic [ProfileWidth-1:0]              profile;
    logic [ClassWidth-1:0]                class_id;
    logic [3:0]                           npaths;
    logic [MaxPaths-1:0][WeightWidth-1:0] weight;
    logic [MaxPaths-1:0]                  eligible;
    logic                                 seq_valid;
    logic [SeqWidth-1:0]                  seq_hi;
    logic [SeqMapWidth-1:0]               seq_map;
    logic [TokenWidth-1:0]                tokens;
    logic [TsWidth-1:0]                   tb_stamp;
    logic [GapWidth-1:0]                  gap;
    logic [MaxPaths-1:0][RateWidth-1:0]   rate;
  } flow_row_t;

  // PATH_CC ROW
  // completed and entropy are modified in the first modify stage, rtt in the second,
  // cwnd, inv_srtt and window in the rate path.
  typedef struct packed {
    logic [PosWidth-1:0]     completed;
    logic [EntropyWidth-1:0] entropy;
    rtt_state_t              rtt;
    logic [CwndWidth-1:0]    cwnd;
    inv_t                    inv_srtt;
    logic [PosWidth-1:0]     window;
  } path_row_t;

  typedef struct packed {
    flow_row_t flow;
    path_row_t path;
  } image_t;

  // OP RECORD
  typedef struct packed {
    logic                         is_cmd;
    cmd_t                         cmd;
    logic                         last;          // last micro-op of its command
    logic [2:0]                   kind;
    logic                         ecn;
    logic                         retx;
    logic [PathWidth-1:0]         path;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]          gen;
    logic [SeqWidth-1:0]          seq;
    logic [PosWidth-1:0]          pos;
    logic [TsWidth-1:0]           t32;
    logic                         sample_valid;
    logic [RttWidth-1:0] sample;
    logic                         early_reject;  // stateless verdict at ingress
    reject_e                      early_cause;
    cpl_status_e                  early_status;  // BAD_ARG or BAD_PROFILE of a command
  } op_t;

  // VERDICT OF THE MODIFY STAGES
  typedef struct packed {
    logic        accept;        // event accepted or command passed its checks
    reject_e     cause;
    cpl_status_e status;
    logic        advanced;      // C moved forward
    logic        elig_changed;
    logic        epoch;
    logic        write_flow;
    logic        write_path;
  } verdict_t;

  // PIPELINE STAGE
  typedef struct packed {
    logic       valid;
    logic       ctx;    // carries a context image
    logic [1:0] bank;   // FLOW_CC and PATH_CC bank of the slot
    op_t        op;
  } stage_t;

  // FIELD GROUPS
  // A publish refreshes the rows of younger ops except the fields they have already set, and
  // an op takes the fields of its own stage from the youngest older op on the row.
  // verilator lint_off UNUSEDSIGNAL
  function automatic flow_row_t flow_late(flow_row_t row, flow_row_t source);
    flow_row_t result;
    result      = row;
    result.gap  = source.gap;
    result.rate = source.rate;
    return result;
  endfunction

  function automatic path_row_t path_late(path_row_t row, path_row_t source);
    path_row_t result;
    result          = row;
    result.cwnd     = source.cwnd;
    result.inv_srtt = source.inv_srtt;
    result.window   = source.window;
    return result;
  endfunction

  function automatic path_row_t path_rtt_late(path_row_t row, path_row_t source);
    path_row_t result;
    result     = path_late(row, source);
    result.rtt = source.rtt;
    return result;
  endfunction

  function automatic flow_row_t flow_early(flow_row_t row, flow_row_t source);
    flow_row_t result;
    result      = source;
    result.gap  = row.gap;
    result.rate = row.rate;
    return result;
  endfunction

  function automatic path_row_t path_early(path_row_t row, path_row_t source);
    path_row_t result;
    result           = row;
    result.completed = source.completed;
    result.entropy   = source.entropy;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
