// Register writes between descriptors

int unsigned late_after[$];
logic [11:0] late_addr[$];
logic [31:0] late_value[$];
int late_beat[$];
bit late_busy = 0;

// Queue a write for once descriptor after is accepted, and estimate beat beat when it is not -1
function automatic void late_write_queue(int unsigned after, int beat, logic [11:0] addr,
                                         logic [31:0] value);
  late_after.push_back(after);
  late_beat.push_back(beat);
  late_addr.push_back(addr);
  late_value.push_back(value);
endfunction

function automatic bit late_writes_done();
  return !late_busy;
endfunction

// Write each group once its descriptor is accepted, holding back the next descriptor
task automatic late_writes_run();
  int index = 0;
  while (index < late_after.size()) begin
    int unsigned after = late_after[index];
    while (desc_src.accepted.size() <= after) @(posedge clk);
    while (index < late_after.size() && late_after[index] == after) begin
      // Wait for the packet to bind, so that the write lands after its first estimate beat
      while (int'(chest_src.accepted.size()) <= late_beat[index]) @(posedge clk);
      apb.write_ok(late_addr[index], late_value[index]);
      index++;
    end
    desc_src.limit = index < late_after.size() ? int'(late_after[index]) + 1 : -1;
  end
  late_busy = 0;
endtask

task automatic late_writes_start();
  if (late_after.size() == 0) return;
  note($sformatf("%0d register writes between descriptors", late_after.size()));
  desc_src.limit = int'(late_after[0]) + 1;
  late_busy = 1;
  fork
    late_writes_run();
  join_none
endtask
