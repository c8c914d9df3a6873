// AXI4 and stream ports of the Verilated adapter

#pragma once

#include <cstring>

#include "qd_io.h"

namespace qd {

template <class Wide> void bytes_to_wide(Wide& port, const uint8_t* bytes, int count) {
  for (int i = 0; i < count / 4; ++i) {
    uint32_t word;
    memcpy(&word, bytes + 4 * i, 4);
    port[i] = word;
  }
}

template <class Wide> void wide_to_bytes(const Wide& port, uint8_t* bytes, int count) {
  for (int i = 0; i < count / 4; ++i) {
    uint32_t word = port[i];
    memcpy(bytes + 4 * i, &word, 4);
  }
}

// Drive the inputs
template <class Top> void axi_inputs(Top& t, const DieIo& p) {
  t.s_axi_awvalid = p.s_axi.aw.valid;
  t.s_axi_awid = p.s_axi.aw.id;
  t.s_axi_awaddr = p.s_axi.aw.addr;
  t.s_axi_awlen = p.s_axi.aw.len;
  t.s_axi_awsize = p.s_axi.aw.size;
  t.s_axi_awburst = p.s_axi.aw.burst;
  t.s_axi_awlock = p.s_axi.aw.lock;
  t.s_axi_awcache = p.s_axi.aw.cache;
  t.s_axi_awprot = p.s_axi.aw.prot;
  t.s_axi_awqos = p.s_axi.aw.qos;
  t.s_axi_awregion = p.s_axi.aw.region;
  t.s_axi_wvalid = p.s_axi.w.valid;
  bytes_to_wide(t.s_axi_wdata, p.s_axi.w.data.data(), AXI_BYTES);
  t.s_axi_wstrb = p.s_axi.w.strb;
  t.s_axi_wlast = p.s_axi.w.last;
  t.s_axi_bready = p.s_axi.b.ready;
  t.s_axi_arvalid = p.s_axi.ar.valid;
  t.s_axi_arid = p.s_axi.ar.id;
  t.s_axi_araddr = p.s_axi.ar.addr;
  t.s_axi_arlen = p.s_axi.ar.len;
  t.s_axi_arsize = p.s_axi.ar.size;
  t.s_axi_arburst = p.s_axi.ar.burst;
  t.s_axi_arlock = p.s_axi.ar.lock;
  t.s_axi_arcache = p.s_axi.ar.cache;
  t.s_axi_arprot = p.s_axi.ar.prot;
  t.s_axi_arqos = p.s_axi.ar.qos;
  t.s_axi_arregion = p.s_axi.ar.region;
  t.s_axi_rready = p.s_axi.r.ready;

  t.m_axi_awready = p.m_axi.aw.ready;
  t.m_axi_wready = p.m_axi.w.ready;
  t.m_axi_bvalid = p.m_axi.b.valid;
  t.m_axi_bid = p.m_axi.b.id;
  t.m_axi_bresp = p.m_axi.b.resp;
  t.m_axi_arready = p.m_axi.ar.ready;
  t.m_axi_rvalid = p.m_axi.r.valid;
  t.m_axi_rid = p.m_axi.r.id;
  bytes_to_wide(t.m_axi_rdata, p.m_axi.r.data.data(), AXI_BYTES);
  t.m_axi_rresp = p.m_axi.r.resp;
  t.m_axi_rlast = p.m_axi.r.last;

  t.st_in_valid = p.st_in.valid;
  bytes_to_wide(t.st_in_data, p.st_in.data.data(), STREAM_BYTES);
  t.st_in_last = p.st_in.last;
  t.st_in_bytes = p.st_in.bytes;
  t.st_out_ready = p.st_out.ready;
}

// Sample the outputs
template <class Top> void axi_outputs(const Top& t, DieIo& p) {
  p.s_axi.aw.ready = t.s_axi_awready;
  p.s_axi.w.ready = t.s_axi_wready;
  p.s_axi.b.valid = t.s_axi_bvalid;
  p.s_axi.b.id = t.s_axi_bid;
  p.s_axi.b.resp = t.s_axi_bresp;
  p.s_axi.ar.ready = t.s_axi_arready;
  p.s_axi.r.valid = t.s_axi_rvalid;
  p.s_axi.r.id = t.s_axi_rid;
  wide_to_bytes(t.s_axi_rdata, p.s_axi.r.data.data(), AXI_BYTES);
  p.s_axi.r.resp = t.s_axi_rresp;
  p.s_axi.r.last = t.s_axi_rlast;

  p.m_axi.aw.valid = t.m_axi_awvalid;
  p.m_axi.aw.id = t.m_axi_awid;
  p.m_axi.aw.addr = t.m_axi_awaddr;
  p.m_axi.aw.len = t.m_axi_awlen;
  p.m_axi.aw.size = t.m_axi_awsize;
  p.m_axi.aw.burst = t.m_axi_awburst;
  p.m_axi.aw.lock = t.m_axi_awlock;
  p.m_axi.aw.cache = t.m_axi_awcache;
  p.m_axi.aw.prot = t.m_axi_awprot;
  p.m_axi.aw.qos = t.m_axi_awqos;
  p.m_axi.aw.region = t.m_axi_awregion;
  p.m_axi.w.valid = t.m_axi_wvalid;
  wide_to_bytes(t.m_axi_wdata, p.m_axi.w.data.data(), AXI_BYTES);
  p.m_axi.w.strb = t.m_axi_wstrb;
  p.m_axi.w.last = t.m_axi_wlast;
  p.m_axi.b.ready = t.m_axi_bready;
  p.m_axi.ar.valid = t.m_axi_arvalid;
  p.m_axi.ar.id = t.m_axi_arid;
  p.m_axi.ar.addr = t.m_axi_araddr;
  p.m_axi.ar.len = t.m_axi_arlen;
  p.m_axi.ar.size = t.m_axi_arsize;
  p.m_axi.ar.burst = t.m_axi_arburst;
  p.m_axi.ar.lock = t.m_axi_arlock;
  p.m_axi.ar.cache = t.m_axi_arcache;
  p.m_axi.ar.prot = t.m_axi_arprot;
  p.m_axi.ar.qos = t.m_axi_arqos;
  p.m_axi.ar.region = t.m_axi_arregion;
  p.m_axi.r.ready = t.m_axi_rready;

  p.st_in.ready = t.st_in_ready;
  p.st_out.valid = t.st_out_valid;
  wide_to_bytes(t.st_out_data, p.st_out.data.data(), STREAM_BYTES);
  p.st_out.last = t.st_out_last;
  p.st_out.bytes = t.st_out_bytes;
}

}  // namespace qd
