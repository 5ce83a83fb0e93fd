// CPU receive ring and interrupt causes of one switch

class lrs_rx_slot;
  int        first;
  int        next;
  int        pages;
  int        length;
  bit        group;
  longint    id;
endclass

class lrs_cpu_rx_model;
  bit running;
  int start_page;
  int stop_page;
  int current;
  int boundary;
  int used;

  // Frames the model has placed in the ring and not yet seen on m_axis. While the CPU reads,
  // tests leave this empty and each frame is placed as it arrives on m_axis, which gives the
  // same pages because frames leave the ring in the order they were stored.
  lrs_rx_slot stored[$];

  // While set, frames for the CPU are placed at dequeue in the order the model decides them.
  // Tests set it only while the CPU reads nothing and frames reach the ring one at a time.
  bit place_at_dequeue;

  longint unsigned overflow;
  longint unsigned dropped;
  bit [7:0] irq_status;
  bit [7:0] irq_mask;

  function new();
    reset();
  endfunction

  function void reset();
    running = 1;
    start_page = 0;
    stop_page = RxRingPages;
    current = 0;
    boundary = 0;
    used = 0;
    stored.delete();
    place_at_dequeue = 0;
    overflow = 0;
    dropped = 0;
    irq_status = '0;
    irq_mask = '0;
  endfunction

  function int capacity();
    return (stop_page > start_page) ? stop_page - start_page : 0;
  endfunction

  function int free_pages();
    return capacity() - used;
  endfunction

  static function int pages_of(int length);
    return (length + RxHeaderBytes + RxPageBytes - 1) / RxPageBytes;
  endfunction

  function int advance(int page, int pages);
    int next = page + pages;
    if (next >= stop_page) next = next - stop_page + start_page;
    return next;
  endfunction

  function bit fits(int length);
    return pages_of(length) <= free_pages();
  endfunction

  static function logic [31:0] header(lrs_rx_slot slot);
    return {16'(slot.length), 8'(slot.next), 2'b00, slot.group, 5'b00001};
  endfunction

  // A frame reaches the ring. Returns the slot, or null when it is dropped.
  function lrs_rx_slot store(const ref bytes_t data);
    lrs_rx_slot slot;
    if (!running) begin
      dropped++;
      return null;
    end
    slot = place(data);
    if (slot == null) begin
      overflow++;
      irq_status[IrqCpuRxOverflow] = 1;
    end
    return slot;
  endfunction

  function lrs_rx_slot place(const ref bytes_t data);
    lrs_rx_slot slot;
    if (!fits(data.size())) return null;
    slot = new();
    slot.first = current;
    slot.length = data.size();
    slot.pages = pages_of(slot.length);
    slot.next = advance(current, slot.pages);
    slot.group = is_group(mac_at(data, 0));
    slot.id = frame_id(data);
    current = slot.next;
    used += slot.pages;
    irq_status[IrqCpuRxStored] = 1;
    stored.push_back(slot);
    return slot;
  endfunction

  // The frame at the head of the ring has left on m_axis
  function lrs_rx_slot stream(const ref bytes_t data);
    lrs_rx_slot slot;
    if (stored.size() == 0 && place(data) == null) return null;
    slot = stored.pop_front();
    boundary = slot.next;
    used -= slot.pages;
    return slot;
  endfunction

  // Register writes. Returns 1 when the design must answer with PSLVERR.
  function bit write(reg_addr_t addr, logic [31:0] data);
    case (addr)
      AddrRxCtrl: begin
        if (data[0] && !running) begin
          boundary = current;
          used = 0;
          stored.delete();
        end
        running = data[0];
      end
      AddrRxStart: begin
        if (running) return 1;
        start_page = data[5:0];
      end
      AddrRxStop: begin
        if (running) return 1;
        stop_page = data[6:0];
      end
      AddrRxCurrent: begin
        if (running) return 1;
        current = data[5:0];
      end
      AddrIrqStatus: irq_status &= ~data[7:0];
      AddrIrqMask: irq_mask = data[7:0];
      AddrCntCpuRxOverflow: overflow = 0;
      AddrCntCpuRxDrop: dropped = 0;
      default: ;
    endcase
    return 0;
  endfunction

  function bit irq();
    return (irq_status & irq_mask) != 0;
  endfunction
endclass
