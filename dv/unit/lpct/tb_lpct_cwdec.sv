// Codeword decoder stand-in for CONTROL payloads

module tb_lpct_cwdec
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_flush,
    input logic i_backpressure,

    input  logic    i_nib_valid,
    input  nibble_t i_nib_data,
    input  logic    i_nib_last,
    output logic    o_nib_ready,

    output logic           o_seg_valid,
    output logic           o_ctl_valid,
    output ctl_op_e        o_ctl_op,
    output logic    [31:0] o_ctl_data,
    output logic    [ 3:0] o_ctl_entry,
    output logic    [ 4:0] o_ctl_len,
    output logic           o_done,
    output logic           o_error
);

  bit bits[$];
  logic last_seen;
  logic finished;
  int ready_count;

  assign o_nib_ready = ~i_backpressure | (ready_count % 3 != 0);

  function automatic int unsigned take_bits(int count);
    int unsigned value;
    value = 0;
    for (int k = 0; k < count; k++) value = (value << 1) | int'(bits.pop_front());
    return value;
  endfunction

  // Accept nibbles bit 3 first and decode one codeword per cycle
  always_ff @(posedge i_clk) begin
    o_seg_valid <= 1'b0;
    o_ctl_valid <= 1'b0;
    o_done      <= 1'b0;
    o_error     <= 1'b0;
    ready_count <= ready_count + 1;
    if (!i_rst_n || i_flush) begin
      bits.delete();
      last_seen <= 1'b0;
      finished  <= 1'b0;
    end else begin
      if (i_nib_valid && o_nib_ready) begin
        for (int b = 3; b >= 0; b--) bits.push_back(i_nib_data[b]);
        last_seen <= i_nib_last;
        finished  <= 1'b0;
      end
      if (finished) begin
        // Wait for the next frame
      end else if (bits.size() >= 4) begin
        int unsigned prefix;
        int unsigned op;
        int unsigned need;
        prefix = (bits[0] << 3) | (bits[1] << 2) | (bits[2] << 1) | bits[3];
        need   = 0;
        if (prefix == 4'b1011) begin
          void'(take_bits(4));
        end else if (prefix == 4'b1010) begin
          if (bits.size() >= 8) begin
            op = (bits[4] << 3) | (bits[5] << 2) | (bits[6] << 1) | bits[7];
            unique case (op)
              1: need = 16;
              2, 3: need = 32;
              4: need = 0;
              5: begin
                if (bits.size() >= 17) begin
                  need = 9 + 1 + ((bits[12] << 4) | (bits[13] << 3) | (bits[14] << 2) |
                                  (bits[15] << 1) | bits[16]);
                end else begin
                  need = 99;
                end
              end
              6: need = 16;
              default: need = 0;
            endcase
            if (op == 0 || op > 6) begin
              o_error  <= 1'b1;
              finished <= 1'b1;
            end else if (bits.size() >= 8 + need) begin
              void'(take_bits(8));
              o_ctl_valid <= 1'b1;
              o_ctl_op    <= ctl_op_e'(op);
              o_ctl_entry <= '0;
              o_ctl_len   <= '0;
              o_ctl_data  <= '0;
              if (op == 5) begin
                int unsigned length;
                o_ctl_entry <= 4'(take_bits(4));
                length = take_bits(5);
                o_ctl_len  <= 5'(length);
                o_ctl_data <= take_bits(int'(length) + 1);
              end else if (need != 0) begin
                o_ctl_data <= take_bits(int'(need));
              end
            end
          end
        end else if (prefix == 4'b1000) begin
          if (bits.size() >= 9) begin
            need = 9 + 1 + ((bits[4] << 4) | (bits[5] << 3) | (bits[6] << 2) | (bits[7] << 1) |
                            bits[8]);
            if (bits.size() >= need) begin
              void'(take_bits(int'(need)));
              o_seg_valid <= 1'b1;
            end
          end
        end else if (prefix == 4'b1001) begin
          if (bits.size() >= 16) begin
            void'(take_bits(16));
            o_seg_valid <= 1'b1;
          end
        end else begin
          void'(take_bits(4));
          o_seg_valid <= 1'b1;
        end
      end else if (last_seen && bits.size() < 4) begin
        // Trailing bits must be zero
        finished <= 1'b1;
        if (bits.size() != 0 && take_bits(bits.size()) != 0) o_error <= 1'b1;
        else o_done <= 1'b1;
      end
      if (!finished && last_seen && bits.size() >= 4 && i_nib_valid == 1'b0) begin
        // An incomplete codeword at the end is an error
        int unsigned prefix2;
        prefix2 = (bits[0] << 3) | (bits[1] << 2) | (bits[2] << 1) | bits[3];
        if (prefix2 == 4'b1010 && bits.size() < 8) begin
          o_error  <= 1'b1;
          finished <= 1'b1;
        end
      end
    end
  end

endmodule
