// MAX READ REQUEST SIZE
// Traffic at each max read request size, with every host read held to it.

int unsigned mrrs_limit = 0;  // bytes, 0 while unchecked
int unsigned mrrs_over = 0;
int unsigned mrrs_largest = 0;

always @(posedge clk)
  if (rst_n && mrrs_limit != 0 && host_arvalid && host_arready) begin
    int unsigned bytes;
    bytes = (host_arlen + 1) << host_arsize;
    if (bytes > mrrs_largest) mrrs_largest = bytes;
    if (bytes > mrrs_limit) begin
      mrrs_over++;
      if (mrrs_over <= 3)
        $display("[%0d] host read of %0d bytes at %h above the %0d-byte limit", cycle, bytes,
                 host_araddr, mrrs_limit);
    end
  end

task automatic test_max_read_req();
  bring_up(2);
  for (int i = 0; i < 4; i++) begin
    bit [2:0] setting;
    setting = (i == 0) ? 3'd5 : (i == 1) ? 3'd0 : (i == 2) ? 3'd3 : 3'd4;
    drain();
    ep_max_read_req = setting;
    mrrs_limit = 128 << setting;
    mrrs_over = 0;
    mrrs_largest = 0;
    traffic(1, 12, 64, 64'd8192 * i);
    traffic(2, 12, 64, 64'd8192 * i + 4096);
    drain();
    $display("MEASURE max_read_req %0d bytes: largest host read %0d bytes", mrrs_limit,
             mrrs_largest);
    if (mrrs_over != 0)
      tb_fail($sformatf("%0d host reads above the max read request size of %0d bytes",
                        mrrs_over, mrrs_limit));
    if (mrrs_largest <= mrrs_limit / 2 && setting != 3'd5)
      tb_fail($sformatf("no host read above %0d bytes at a %0d-byte max read request size",
                        mrrs_largest, mrrs_limit));
  end
  mrrs_limit = 0;
  ep_max_read_req = 3'd2;
endtask

// TEST SELECTION
function automatic bit is_mrrs_test(input string name);
  return name inside {"max_read_req"};
endfunction

task automatic run_mrrs_test(input string name);
  case (name)
    "max_read_req": test_max_read_req();
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
