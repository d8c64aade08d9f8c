// ============================================================================
// tb_pcap.h : pcap capture writer and reader
// ============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_frame.h"

namespace tb {

class PcapWriter {
 public:
  PcapWriter() = default;
  ~PcapWriter();
  PcapWriter(const PcapWriter&)            = delete;
  PcapWriter& operator=(const PcapWriter&) = delete;

  bool open(const std::string& path);
  void write(uint64_t time_ns, const Bytes& bytes);
  void flush();
  void close();

 private:
  std::FILE* file_ = nullptr;
};

// Returns false when the file is missing or not a pcap of Ethernet frames
bool read_pcap(const std::string& path, std::vector<Bytes>& frames, std::string& error);

}  // namespace tb
