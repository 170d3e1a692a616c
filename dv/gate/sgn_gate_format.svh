  // STIMULUS ENTRY
  // The cycle counts from the first read of STATUS.INIT_DONE as 1.
  typedef struct packed {
    logic [31:0] cycle;
    logic [3:0] kind;
    logic [3:0] port;
    logic [11:0] alloc_id;
    logic [15:0] frame;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
  } stim_entry_t;

  localparam int unsigned STIM_W = 164;
  localparam int unsigned STIM_DEPTH = 4096;
  localparam logic [3:0] STIM_WRITE = 4'd1;  // a address, b data, c response
  localparam logic [3:0] STIM_READ = 4'd2;  // a address, b data, c mask of the bits compared
  localparam logic [3:0] STIM_TICK = 4'd3;
  localparam logic [3:0] STIM_REPORT = 4'd4;  // a bytes
  localparam logic [3:0] STIM_USAGE = 4'd5;  // a used bytes, b idle bytes
  localparam logic [3:0] STIM_IRQ = 4'd6;  // b[0] level of irq
  localparam logic [3:0] STIM_END = 4'd7;

  // EXPECTED BEAT
  // The lists end with a beat of all ones.
  typedef struct packed {
    logic [3:0] port;
    logic [15:0] frame;
    logic [3:0] late;
    logic [3:0] last;
    logic [63:0] tdata;
  } beat_t;

  localparam int unsigned BEAT_W = 92;
  localparam int unsigned BEAT_DEPTH = 1024;
