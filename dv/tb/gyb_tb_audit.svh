// Writeback audit: a line reaches DRAM no more often than requesters wrote it.
bit [31:0] audit_wr_requests[bit [LINE_ADDR_W-1:0]];  // write line requests accepted
bit [31:0] audit_dram_writes[bit [LINE_ADDR_W-1:0]];  // line writes accepted by DRAM

// Every accepted write line request may dirty its line once, whether or not a strobe is set
function automatic void audit_slave_write(gyb_axi_txn t);
  if (t.expect_err) return;
  foreach (t.lines[k])
  audit_wr_requests[t.lines[k]] = (audit_wr_requests.exists(t.lines[k]) ?
                                   audit_wr_requests[t.lines[k]] : 0) + 1;
endfunction

// A line written to DRAM more often than it was written at the ports was written back twice
function automatic void audit_dram_write(bit [LINE_ADDR_W-1:0] line);
  bit [31:0] requests;
  audit_dram_writes[line] = (audit_dram_writes.exists(line) ? audit_dram_writes[line] : 0) + 1;
  requests = audit_wr_requests.exists(line) ? audit_wr_requests[line] : 0;
  if (audit_dram_writes[line] > requests)
    tb_error($sformatf(
             "line %010h written to DRAM %0d times after %0d write requests",
             {
               line, 6'd0
             },
             audit_dram_writes[line],
             requests
             ));
endfunction

function automatic int unsigned audit_line_writes(bit [ADDR_W-1:0] addr);
  bit [LINE_ADDR_W-1:0] line;
  line = addr[ADDR_W-1:OFFSET_W];
  return audit_dram_writes.exists(line) ? int'(audit_dram_writes[line]) : 0;
endfunction
