package kb_dma_ref_pkg;

  import kb_pkg::*;

  // element index, dimension d in idx[d]
  typedef bit [3:0][31:0] idx_t;

  // one expected on-chip write
  typedef struct {
    kb_dst_e     dst;
    int unsigned bank;
    int unsigned addr;
    bit          wide;
    bit [255:0]  data;
  } ref_write_t;

  // memory seen by the bus model: a fixed pattern until a byte is written
  class kb_dma_memory;
    byte unsigned written[longint unsigned];

    function automatic byte unsigned pattern(longint unsigned addr);
      longint unsigned h;
      h = (addr & 40'hff_ffff_ffff) * 64'h9e37_79b9_7f4a_7c15;
      h = h ^ (h >> 29);
      return byte'(h >> 17);
    endfunction

    function automatic byte unsigned read(longint unsigned addr);
      addr &= 40'hff_ffff_ffff;
      if (written.exists(addr)) begin
        return written[addr];
      end
      return pattern(addr);
    endfunction

    function automatic void write(longint unsigned addr, byte unsigned value);
      written[addr&40'hff_ffff_ffff] = value;
    endfunction

    function automatic void reset();
      written.delete();
    endfunction
  endclass

  function automatic longint unsigned box_count(kb_dma_box_t box);
    return longint'(box.count0) * box.count1 * box.count2 * box.count3;
  endfunction

  function automatic int unsigned count_of(kb_dma_box_t box, int dim);
    case (dim)
      0: return box.count0;
      1: return box.count1;
      2: return box.count2;
      default: return box.count3;
    endcase
  endfunction

  // size of the element at idx: the last index along group_dim takes elem_last_bytes
  function automatic int unsigned elem_size(kb_dma_box_t box, idx_t idx);
    if (idx[box.group_dim] == count_of(box, box.group_dim) - 1) begin
      return box.elem_last_bytes;
    end
    return box.elem_bytes;
  endfunction

  function automatic longint unsigned elem_addr(kb_dma_box_t box, idx_t idx);
    longint unsigned a;
    a = box.base;
    a += longint'(idx[0]) * box.stride0;
    a += longint'(idx[1]) * box.stride1;
    a += longint'(idx[2]) * box.stride2;
    a += longint'(idx[3]) * box.stride3;
    return a & 40'hff_ffff_ffff;
  endfunction

  // element order of a box, dimension 0 fastest
  function automatic void box_elements(kb_dma_box_t box, ref idx_t list[$]);
    idx_t idx;
    list.delete();
    if (box_count(box) == 0) begin
      return;
    end
    for (int unsigned i3 = 0; i3 < box.count3; i3++) begin
      for (int unsigned i2 = 0; i2 < box.count2; i2++) begin
        for (int unsigned i1 = 0; i1 < box.count1; i1++) begin
          for (int unsigned i0 = 0; i0 < box.count0; i0++) begin
            idx = {i3, i2, i1, i0};
            list.push_back(idx);
          end
        end
      end
    end
  endfunction

  // activation placement: bank {buffer, y[0], x[0] ^ g[0]},
  // word word_base + g * plane + (y / 2) * half_width + x / 2
  function automatic void act_place(kb_onchip_map_t map, int unsigned x, int unsigned y,
                                    int unsigned g, output int unsigned bank,
                                    output int unsigned addr);
    x &= 9'h1ff;
    y &= 9'h1ff;
    g &= 8'hff;
    bank = (int'(map.buffer) << 2) | ((y & 1) << 1) | ((x ^ g) & 1);
    addr = (map.word_base + g * map.plane + (y / 2) * map.half_width + x / 2) % 1024;
  endfunction

  function automatic int unsigned linear_unit(kb_onchip_map_t map, idx_t idx);
    return (map.word_base + idx[0] + idx[1] * map.word_stride1 + idx[2] * map.word_stride2
        + idx[3] * map.word_stride3) % 2048;
  endfunction

  // writes a load must make, one per on-chip word
  function automatic void load_expect(kb_load_t load, kb_dma_memory mem, ref ref_write_t writes[$],
                                      output string problem);
    idx_t elems[$];
    bit [255:0] wide_data[int unsigned];
    bit [1:0] wide_halves[int unsigned];
    problem = "";
    writes.delete();
    box_elements(load.box, elems);
    foreach (elems[e]) begin
      idx_t idx;
      int unsigned size;
      longint unsigned addr;
      bit [127:0] data;
      ref_write_t w;
      idx  = elems[e];
      size = elem_size(load.box, idx);
      addr = elem_addr(load.box, idx);
      data = '0;
      for (int b = 0; b < int'(size); b++) begin
        data[8*b+:8] = mem.read(addr + b);
      end
      w.dst  = load.map.dst;
      w.wide = 1'b0;
      w.data = {128'b0, data};
      if (load.map.dst == DstAct) begin
        act_place(load.map, idx[load.map.x_dim], idx[load.map.y_dim], idx[load.box.group_dim],
                  w.bank, w.addr);
        writes.push_back(w);
      end else if (load.map.dst == DstWgt) begin
        int unsigned unit;
        unit = linear_unit(load.map, idx);
        if (!wide_halves.exists(unit / 2)) begin
          wide_halves[unit/2] = 2'b00;
          wide_data[unit/2]   = '0;
        end
        wide_data[unit/2][128*(unit%2)+:128] = data;
        wide_halves[unit/2][unit%2] = 1'b1;
      end else begin
        w.bank = load.map.buffer;
        w.addr = linear_unit(load.map, idx);
        writes.push_back(w);
      end
    end
    foreach (wide_halves[word]) begin
      ref_write_t w;
      // a run may end on a low half, which is written with the high half zero
      if (wide_halves[word] == 2'b10) begin
        problem = $sformatf("weight word %0d has its high half only", word);
      end
      w.dst  = DstWgt;
      w.bank = load.map.buffer;
      w.addr = word % 1024;
      w.wide = 1'b1;
      w.data = wide_data[word];
      writes.push_back(w);
    end
  endfunction

  // bytes a store must leave in memory, element i of the box taking word i
  function automatic void store_expect(kb_store_t store, bit [127:0] words[$],
                                       ref byte unsigned bytes[longint unsigned]);
    idx_t elems[$];
    bytes.delete();
    box_elements(store.box, elems);
    foreach (elems[e]) begin
      int unsigned size;
      longint unsigned addr;
      size = elem_size(store.box, elems[e]);
      addr = elem_addr(store.box, elems[e]);
      for (int b = 0; b < int'(size); b++) begin
        bytes[(addr+b)&40'hff_ffff_ffff] = words[e][8*b+:8];
      end
    end
  endfunction

endpackage
