// Burst, beat and record formats of the host side.
package atr_host_pkg;

  import atr_pkg::*;

  // AXI4 CODES
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned AxiRespWidth = 2;
  localparam logic [2:0] AxiSizeBeat = 3'd5;  // 32 bytes
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [AxiRespWidth-1:0] AxiRespOkay = 2'b00;

  // WRITE SOURCES, INDEXED BY THEIR OWN AXI ID
  localparam int unsigned WriteSources = 2;
  localparam int unsigned SourceSpillWrite = 0;
  localparam int unsigned SourceRing = 1;

  // BURSTS AND BEATS
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0]  len;   // beats - 1
  } host_req_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } host_wbeat_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [AxiRespWidth-1:0] resp;
    logic                    last;
  } host_rbeat_t;

  // EVENT RING
  localparam int unsigned RecordOffsetWidth = 5;  // 32-byte records
  localparam int unsigned BatchMax = 16;
  localparam int unsigned BatchWidth = 5;  // 0 to 16
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned QueueIdxWidth = 6;
  localparam int unsigned QueuePtrWidth = QueueIdxWidth + 1;  // one wrap bit above the entry index
  localparam int unsigned RingSizeMin = 4;
  localparam int unsigned RingSizeMax = 16;

  // a record as it waits in the overflow queue
  typedef struct packed {
    record_e                      kind;
    logic                         coalesced;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]          gen;
    logic [PathWidth-1:0]         path;
    logic [TimeWidth-1:0]         time_ns;
    logic [31:0]                  word4;
    logic [31:0]                  word5;
    logic [31:0]                  word6;
    logic [31:0]                  word7;
  } ring_record_t;

  // what a sticky flag remembers of the records folded into it
  typedef struct packed {
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]          gen;
    logic [MaxPaths-1:0]          failed;       // latest folded record of the path was a failure
    logic [MaxPaths-1:0]          recovered;    // latest folded record of the path was a recovery
    logic                         flow_failed;
    logic                         host_error;
  } flag_entry_t;

  // word 0 sits in the lowest 32 bits of the beat
  function automatic logic [AxiDataWidth-1:0] record_beat(ring_record_t record);
    return {
      record.word7,
      record.word6,
      record.word5,
      record.word4,
      record.time_ns,
      21'd0,
      record.path,
      record.gen,
      record.flow,
      7'd0,
      record.coalesced,
      record.kind
    };
  endfunction

endpackage
