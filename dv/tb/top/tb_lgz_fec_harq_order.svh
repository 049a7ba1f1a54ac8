// HARQ write order monitor

// A decode job issues no HARQ write before its input read and its HARQ read have delivered
// every line with an OKAY response. Streams are told apart by their AXI ID (input 0 and 8,
// HARQ read 1 and 9, HARQ write 2 and 10) and their jobs by the physical page of the burst.

typedef struct {
  int unsigned id;
  bit image;
  longint unsigned va_page;
} order_user_t;

typedef struct {
  longint unsigned addr;
  int unsigned beats;
  int unsigned beat;
  int unsigned pasid;
} order_burst_t;

localparam longint unsigned ORDER_VPN_MASK = 64'h000F_FFFF_FFFF_FFFF;

// Job streams by physical page, and bursts in flight by AXI ID
order_user_t order_users[longint unsigned][$];
order_burst_t order_reads[16][$];
int unsigned order_writes[16][$];

// Lines delivered per job, and HARQ lines whose write was issued, by line offset in the stream
bit order_lines_input[int unsigned][longint unsigned];
bit order_lines_image[int unsigned][longint unsigned];
bit order_lines_written[int unsigned][longint unsigned];

// Per job: a read error, cycles of the reads and writes seen, HARQ write bursts
bit order_read_error[int unsigned];
bit order_reported[int unsigned];
longint order_reads_end[int unsigned];
longint order_first_read[int unsigned];
longint order_first_write[int unsigned];
longint order_last_write_b[int unsigned];
int unsigned order_write_bursts[int unsigned];
int unsigned order_writes_checked;
int unsigned order_violations;

function automatic bit order_is_input(logic [3:0] axi_id);
  return axi_id == 4'd0 || (DEC_NUM > 1 && axi_id == 4'd8);
endfunction

function automatic bit order_is_harq_read(logic [3:0] axi_id);
  return axi_id == 4'd1 || (DEC_NUM > 1 && axi_id == 4'd9);
endfunction

function automatic bit order_is_harq_write(logic [3:0] axi_id);
  return axi_id == 4'd2 || (DEC_NUM > 1 && axi_id == 4'd10);
endfunction

function automatic longint unsigned order_line_count(longint unsigned va, longint unsigned length);
  return ((va & 64'h3F) + length + 63) >> 6;
endfunction

// Note the pages of a decode job's input and HARQ image, modulo 2^64
function automatic void order_note_job(int unsigned id);
  longint unsigned va;
  longint unsigned length;
  longint unsigned pages;
  longint unsigned vpn;
  longint unsigned pa;
  if (jobs[id].code.opcode != OP_DECODE) return;
  for (int image = 0; image < 2; image++) begin
    if (image && !jobs[id].code.harq_in && !jobs[id].code.harq_out) continue;
    va = image ? jobs[id].harq_va : jobs[id].in_va;
    length = image ? jobs[id].harq_len : jobs[id].in_len;
    pages = ((va & 64'hFFF) + length + 4095) >> 12;
    for (longint unsigned n = 0; n < pages; n++) begin
      vpn = ((va >> 12) + n) & ORDER_VPN_MASK;
      if (va_to_pa(jobs[id].pasid, vpn << 12, pa))
        order_users[pa>>12].push_back('{id: id, image: image[0], va_page: vpn});
    end
  end
endfunction

// Tell whether a job may own a stream's burst now
function automatic bit order_live(int unsigned id, int unsigned pasid);
  if (jobs[id].pasid != pasid || jobs[id].state != JOB_ACCEPTED) return 0;
  return !FOLLOW_DISPATCH || jobs[id].dispatched;
endfunction

// Find the jobs whose read stream covers a line: every live job, since two jobs may share an input
function automatic void order_readers(longint unsigned pa, int unsigned pasid, bit image,
                                      ref int unsigned ids[$], ref longint unsigned offsets[$]);
  longint unsigned va;
  longint unsigned start;
  order_user_t users[$];
  ids.delete();
  offsets.delete();
  if (!order_users.exists(pa >> 12)) return;
  users = order_users[pa>>12];
  foreach (users[i]) begin
    order_user_t user;
    user = users[i];
    if (user.image != image || !order_live(user.id, pasid)) continue;
    if (image && !jobs[user.id].code.harq_in) continue;
    va = (user.va_page << 12) | (pa & 64'hFFF);
    start = image ? jobs[user.id].harq_va : jobs[user.id].in_va;
    ids.push_back(user.id);
    offsets.push_back(((va >> 6) - (start >> 6)) & 64'h03FF_FFFF_FFFF_FFFF);
  end
endfunction

// Find the job of a HARQ write burst: the oldest live job with harq_out on its image that
// has lines left to write, since a job keeps its place until its record lands
function automatic int unsigned order_writer(longint unsigned pa, int unsigned pasid,
                                             output longint unsigned offset);
  int unsigned found;
  longint unsigned va;
  order_user_t users[$];
  found  = 0;
  offset = 0;
  if (!order_users.exists(pa >> 12)) return 0;
  users = order_users[pa>>12];
  foreach (users[i]) begin
    order_user_t user;
    user = users[i];
    if (!user.image || !order_live(user.id, pasid) || !jobs[user.id].code.harq_out) continue;
    if (order_lines_written.exists(user.id) && order_lines_written[user.id].size() >=
        order_line_count(jobs[user.id].harq_va, jobs[user.id].harq_len))
      continue;
    if (found == 0 ||
        (FOLLOW_DISPATCH ? jobs[user.id].dispatch_seq < jobs[found].dispatch_seq : user.id < found))
    begin
      found = user.id;
      va = (user.va_page << 12) | (pa & 64'hFFF);
      offset = ((va >> 6) - (jobs[found].harq_va >> 6)) & 64'h03FF_FFFF_FFFF_FFFF;
    end
  end
  return found;
endfunction

// Take one read beat
function automatic void order_read_beat(logic [3:0] axi_id, logic [1:0] resp, logic last);
  order_burst_t burst;
  int unsigned ids[$];
  longint unsigned offsets[$];
  longint unsigned pa;
  bit image;
  if (order_reads[axi_id].size() == 0) return;
  burst = order_reads[axi_id][0];
  image = order_is_harq_read(axi_id);
  pa = burst.addr + 64 * burst.beat;
  order_readers(pa, burst.pasid, image, ids, offsets);
  foreach (ids[i]) begin
    if (resp != 2'b00) order_read_error[ids[i]] = 1;
    else if (image) order_lines_image[ids[i]][offsets[i]] = 1;
    else order_lines_input[ids[i]][offsets[i]] = 1;
    order_reads_end[ids[i]] = cycle;
  end
  order_reads[axi_id][0].beat++;
  if (last || order_reads[axi_id][0].beat == burst.beats) void'(order_reads[axi_id].pop_front());
endfunction

// Check a HARQ write request against its job's reads
function automatic void order_check_write(logic [3:0] axi_id, longint unsigned pa,
                                          int unsigned beats, int unsigned pasid);
  int unsigned id;
  longint unsigned offset;
  longint unsigned input_lines;
  longint unsigned image_lines;
  longint unsigned input_read;
  longint unsigned image_read;
  string problem;
  id = order_writer(pa, pasid, offset);
  order_writes[axi_id].push_back(id);
  if (id == 0) return;
  for (int unsigned beat = 0; beat < beats; beat++) order_lines_written[id][offset+beat] = 1;
  order_writes_checked++;
  order_write_bursts[id]++;
  if (!order_first_write.exists(id)) order_first_write[id] = cycle;
  input_lines = order_line_count(jobs[id].in_va, jobs[id].in_len);
  image_lines = order_line_count(jobs[id].harq_va, jobs[id].harq_len);
  input_read = order_lines_input.exists(id) ? order_lines_input[id].size() : 0;
  image_read = order_lines_image.exists(id) ? order_lines_image[id].size() : 0;
  problem = "";
  if (order_read_error.exists(id)) problem = "after an error response on its reads";
  else if (input_read < input_lines)
    problem = $sformatf("with %0d of %0d input lines read", input_read, input_lines);
  else if (jobs[id].code.harq_in && image_read < image_lines)
    problem = $sformatf("with %0d of %0d HARQ lines read", image_read, image_lines);
  if (problem == "") return;
  order_violations++;
  if (order_reported.exists(id)) return;
  order_reported[id] = 1;
  fail($sformatf("harq order: HARQ write at %h (id %0d) of job %0d issued %s", pa, axi_id, id,
                 problem));
endfunction

always @(posedge clk) begin
  int unsigned ids[$];
  longint unsigned offsets[$];
  int unsigned id;
  if (!rst_n) begin
    foreach (order_reads[i]) order_reads[i].delete();
    foreach (order_writes[i]) order_writes[i].delete();
  end else begin
    if (m_arvalid && m_arready && (order_is_input(m_arid) || order_is_harq_read(m_arid))) begin
      order_reads[m_arid].push_back('{addr: m_araddr & ~64'h3F, beats: int'(m_arlen) + 1, beat: 0,
                                      pasid: m_aruser[19:0]});
      if (order_is_harq_read(m_arid)) begin
        order_readers(m_araddr, m_aruser[19:0], 1, ids, offsets);
        foreach (ids[i]) if (!order_first_read.exists(ids[i])) order_first_read[ids[i]] = cycle;
      end
    end
    if (m_rvalid && m_rready && (order_is_input(m_rid) || order_is_harq_read(m_rid)))
      order_read_beat(m_rid, m_rresp, m_rlast);
    if (m_awvalid && m_awready && order_is_harq_write(m_awid))
      order_check_write(m_awid, m_awaddr, int'(m_awlen) + 1, m_awuser[19:0]);
    if (m_bvalid && m_bready && order_is_harq_write(m_bid) && order_writes[m_bid].size() != 0) begin
      id = order_writes[m_bid].pop_front();
      if (id != 0) order_last_write_b[id] = cycle;
    end
  end
end
