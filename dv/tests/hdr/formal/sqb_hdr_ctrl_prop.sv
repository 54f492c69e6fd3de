// Frame ordering proof properties

module sqb_hdr_ctrl_prop (
    input logic clk,
    input logic rst_n,

    // Frame starts and ends
    input logic rd_start,
    input logic done,

    // Write bursts as their addresses appear and their responses return
    input logic address,
    input logic response,

    // Bursts whose response is still owed
    input logic [4:0] writes_open
);
  logic [1:0] frames;
  logic wrote;

  // Reads of a frame start only once every write before them has its response
  always_ff @(posedge clk) begin
    if (rst_n && rd_start) begin
      p_start_responses : assert (writes_open == '0 && !address);
    end
  end

  // A frame is done only once its writes have their responses
  always_ff @(posedge clk) begin
    if (rst_n && done) begin
      p_done_responses : assert (writes_open == '0 && !address);
    end
  end

  // Reach a second frame start after a frame that wrote and had its responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames <= '0;
      wrote  <= 1'b0;
    end else begin
      if (rd_start && frames != 2'd3) begin
        frames <= frames + 2'd1;
      end
      if (response && frames != '0) begin
        wrote <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_second_frame : cover (rd_start && wrote);
    end
  end
endmodule
