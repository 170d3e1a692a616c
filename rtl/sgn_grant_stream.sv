// List buffers of one port and the grant stream that drains them.
module sgn_grant_stream
  import sgn_pkg::*;
  import sgn_grant_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SEAL
    input  logic                             write,
    input  logic       [LIST_WORD_IDX_W-1:0] write_index,
    input  list_word_t                       write_word,
    input  logic                             publish,
    input  logic       [   RECORD_CNT_W-1:0] publish_count,
    input  logic                             publish_late,
    input  logic       [        FRAME_W-1:0] publish_frame,
    output logic       [                1:0] buffer_full,
    output logic                             fill_buffer,

    // STREAM
    output logic                     tvalid,
    input  logic                     tready,
    output logic [GRANT_TDATA_W-1:0] tdata,
    output logic                     tlast,
    output logic [GRANT_TUSER_W-1:0] tuser
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BUFFER_ADDR_W = LIST_WORD_IDX_W + 1;
  localparam int unsigned OUTPUT_DEPTH = 2;
  localparam int unsigned OUTPUT_CNT_W = 2;
  // The first word of each buffer is held in flops, so a short list never touches the RAM.
  localparam int unsigned HELD_WORDS = 1;

  localparam grant_record_t EMPTY_RECORD = '{kind: REC_EMPTY, default: '0};

  typedef struct packed {
    grant_record_t record;
    logic last;
    logic [GRANT_TUSER_W-1:0] user;
  } beat_t;

  // BUFFER STATE
  // A buffer is full from its publish until its last beat is taken, and unread until its last
  // read is issued. The three selectors walk the two buffers in the same order.
  logic [BUFFERS-1:0] full;
  logic [BUFFERS-1:0] unread;
  logic [BUFFERS-1:0][RECORD_CNT_W-1:0] count;
  logic [BUFFERS-1:0][GRANT_TUSER_W-1:0] user;
  logic fill_select;
  logic read_select;
  logic drain_select;
  logic [RECORD_IDX_W-1:0] read_index;

  logic [RECORD_CNT_W-1:0] read_count;
  logic list_empty;
  logic last_beat;
  logic space;
  logic issue;
  logic taken;

  logic pending_valid;
  logic pending_last;
  logic pending_empty;
  logic [GRANT_TUSER_W-1:0] pending_user;
  logic [LANE_W-1:0] read_lane;
  logic [LANE_W-1:0] pending_lane;
  list_word_t read_data;
  list_word_t held_word;
  list_word_t pending_word;

  beat_t output_beat[OUTPUT_DEPTH];
  logic output_head;
  logic output_tail;
  logic [OUTPUT_CNT_W-1:0] output_count;
  beat_t front;

  assign buffer_full = full;
  assign fill_buffer = fill_select;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full         <= '0;
      unread       <= '0;
      fill_select  <= 1'b0;
      read_select  <= 1'b0;
      drain_select <= 1'b0;
      read_index   <= '0;
    end else begin
      if (publish) begin
        full[fill_select]   <= 1'b1;
        unread[fill_select] <= 1'b1;
        fill_select         <= !fill_select;
      end

      if (issue) begin
        if (last_beat) begin
          unread[read_select] <= 1'b0;
          read_select         <= !read_select;
          read_index          <= '0;
        end else begin
          read_index <= read_index + 1'b1;
        end
      end

      if (taken && front.last) begin
        full[drain_select] <= 1'b0;
        drain_select       <= !drain_select;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (publish) begin
      count[fill_select] <= publish_count;
      user[fill_select]  <= {publish_late, publish_frame};
    end
  end

  // READ
  // Reads run ahead of the stream by the two output slots. A slot freed by a beat taken in this
  // cycle counts, so a port that never stalls gets one beat per cycle. A word is read at its first
  // lane and held for the others.
  assign read_lane = LANE_W'(read_index);
  assign read_count = count[read_select];
  assign list_empty = read_count == '0;
  assign last_beat = list_empty || RECORD_CNT_W'(read_index) == read_count - 1'b1;
  assign taken = tvalid && tready;
  assign space = OUTPUT_CNT_W'(output_count + pending_valid) < OUTPUT_CNT_W'(OUTPUT_DEPTH) || taken;
  assign issue = unread[read_select] && space;

  // A job fills only a free buffer and the stream reads only published ones, so no word is read
  // and written in one cycle. The register-file macros leave that case undefined.
  sgn_ram_front #(
      .DEPTH   (BUFFERS * LIST_WORDS),
      .WIDTH   ($bits(list_word_t)),
      .SEGMENTS(BUFFERS),
      .FRONT   (HELD_WORDS)
  ) u_list_ram (
      .clk         (clk),
      .read_enable (issue && !list_empty && read_lane == '0),
      .read_addr   ({read_select, LIST_WORD_IDX_W'(read_index >> LANE_W)}),
      .read_data   (read_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .read_front  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .write_enable(write),
      .write_addr  (BUFFER_ADDR_W'({fill_select, write_index})),
      .write_data  (write_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else begin
      pending_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pending_last  <= last_beat;
      pending_empty <= list_empty;
      pending_user  <= user[read_select];
      pending_lane  <= read_lane;
    end
  end

  assign pending_word = (pending_lane == '0) ? read_data : held_word;

  always_ff @(posedge clk) begin
    if (pending_valid && pending_lane == '0) held_word <= read_data;
  end

  // OUTPUT SLOTS
  assign front = output_beat[output_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_head  <= 1'b0;
      output_tail  <= 1'b0;
      output_count <= '0;
    end else begin
      if (pending_valid) output_tail <= !output_tail;
      if (taken) output_head <= !output_head;
      output_count <= output_count + OUTPUT_CNT_W'(pending_valid) - OUTPUT_CNT_W'(taken);
    end
  end

  always_ff @(posedge clk) begin
    if (pending_valid) begin
      output_beat[output_tail] <= '{
          record: pending_empty ? EMPTY_RECORD : grant_record_t'(pending_word[pending_lane]),
          last: pending_last,
          user: pending_user
      };
    end
  end

  // Valid is masked by the reset itself, so it is low from the first cycle of a reset. The output
  // slots have no reset, so last and user are masked by valid to leave reset known.
  assign tvalid = output_count != '0 && rst_n;
  assign tdata  = front.record;
  assign tlast  = tvalid && front.last;
  assign tuser  = tvalid ? front.user : '0;

endmodule
