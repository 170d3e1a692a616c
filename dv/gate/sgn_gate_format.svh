// STIMULUS ENTRY
// {cycle[31:0], kind[3:0], port[3:0], alloc_id[11:0], frame[15:0], a[31:0], b[31:0], c[31:0]}, with the
// cycle counted from the first read of STATUS.INIT_DONE as 1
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
// {port[3:0], frame[15:0], late[3:0], last[3:0], tdata[63:0]}, closed by an entry of all ones
localparam int unsigned BEAT_W = 92;
localparam int unsigned BEAT_DEPTH = 1024;
