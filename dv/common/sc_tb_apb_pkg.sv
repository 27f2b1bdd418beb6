// APB4 requester of the cycle-stepped unit testbenches

package sc_tb_apb_pkg;

  typedef struct {
    logic [11:0] addr;
    bit          write;
    logic [31:0] data;
    logic [3:0]  strobe;
  } apb_transfer_t;

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  // Queued transfers for a testbench that drives the completer's inputs once
  // a cycle, right after the edge. The class draws no random values, so the
  // testbench sets the gaps and the idle bus values from its own stream.
  class apb_schedule;
    apb_transfer_t queue        [$];
    apb_transfer_t current;
    apb_phase_e    phase;
    int unsigned   access_cycle;
    int unsigned   gap;

    function new();
      clear();
    endfunction

    function void clear();
      queue.delete();
      phase        = APB_IDLE;
      access_cycle = 0;
      gap          = 0;
    endfunction

    // Queue a full-word write or read of one register word
    function void write_word(logic [5:0] word, logic [31:0] data);
      queue.push_back('{addr: {4'd0, word, 2'd0}, write: 1'b1, data: data, strobe: 4'hf});
    endfunction

    function void read_word(logic [5:0] word);
      queue.push_back('{addr: {4'd0, word, 2'd0}, write: 1'b0, data: '0, strobe: 4'hf});
    endfunction

    function bit busy();
      return queue.size() > 0 || phase != APB_IDLE;
    endfunction

    // Move from setup to access, or hold an access phase that PREADY did not
    // complete. Returns 0 where the cycle is free for the next transfer.
    function bit advance(bit completed);
      if (phase == APB_SETUP) begin
        phase        = APB_ACCESS;
        access_cycle = 0;
        return 1'b1;
      end
      if (phase == APB_ACCESS && !completed) begin
        access_cycle++;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Idle through the gap, then start the setup phase of the next queued transfer
    function void next(bit start_allowed);
      if (gap > 0) begin
        gap--;
        phase = APB_IDLE;
      end else if (queue.size() > 0 && start_allowed) begin
        start();
      end else begin
        phase = APB_IDLE;
      end
    endfunction

    // Start the setup phase of the next queued transfer now
    function void start();
      current = queue.pop_front();
      phase   = APB_SETUP;
      gap     = 0;
    endfunction

    function bit sel();
      return phase != APB_IDLE;
    endfunction

    function bit enable();
      return phase == APB_ACCESS;
    endfunction
  endclass

endpackage
