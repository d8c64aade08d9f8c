// ============================================================================
// tb_pcap.cpp : pcap capture writer and reader
// ============================================================================
#include "tb_pcap.h"

namespace tb {

// ----------------------------------------------------------------------------
// Format constants
// ----------------------------------------------------------------------------
constexpr uint32_t MAGIC_US       = 0xA1B2C3D4u;
constexpr uint32_t MAGIC_NS       = 0xA1B23C4Du;
constexpr uint32_t LINKTYPE_ETHER = 1;
constexpr uint32_t SNAPLEN        = 65535;

static void put32(std::FILE* file, uint32_t value) { std::fwrite(&value, 4, 1, file); }
static void put16(std::FILE* file, uint16_t value) { std::fwrite(&value, 2, 1, file); }

static uint32_t swap32(uint32_t value) {
  return (value >> 24) | ((value >> 8) & 0xFF00u) | ((value << 8) & 0xFF0000u) | (value << 24);
}

// ----------------------------------------------------------------------------
// Writer
// ----------------------------------------------------------------------------
PcapWriter::~PcapWriter() { close(); }

bool PcapWriter::open(const std::string& path) {
  close();
  file_ = std::fopen(path.c_str(), "wb");
  if (!file_) return false;
  put32(file_, MAGIC_NS);
  put16(file_, 2);
  put16(file_, 4);
  put32(file_, 0);
  put32(file_, 0);
  put32(file_, SNAPLEN);
  put32(file_, LINKTYPE_ETHER);
  return true;
}

void PcapWriter::write(uint64_t time_ns, const Bytes& bytes) {
  if (!file_) return;
  put32(file_, static_cast<uint32_t>(time_ns / 1000000000ull));
  put32(file_, static_cast<uint32_t>(time_ns % 1000000000ull));
  put32(file_, static_cast<uint32_t>(bytes.size()));
  put32(file_, static_cast<uint32_t>(bytes.size()));
  std::fwrite(bytes.data(), 1, bytes.size(), file_);
}

void PcapWriter::flush() {
  if (file_) std::fflush(file_);
}

void PcapWriter::close() {
  if (file_) std::fclose(file_);
  file_ = nullptr;
}

// ----------------------------------------------------------------------------
// Reader
// ----------------------------------------------------------------------------
bool read_pcap(const std::string& path, std::vector<Bytes>& frames, std::string& error) {
  std::FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  uint32_t header[6];
  if (std::fread(header, 4, 6, file) != 6) {
    error = path + ": short global header";
    std::fclose(file);
    return false;
  }
  bool swapped = header[0] == swap32(MAGIC_US) || header[0] == swap32(MAGIC_NS);
  uint32_t magic = swapped ? swap32(header[0]) : header[0];
  uint32_t link  = swapped ? swap32(header[5]) : header[5];
  if ((magic != MAGIC_US && magic != MAGIC_NS) || link != LINKTYPE_ETHER) {
    error = path + ": not a pcap of Ethernet frames";
    std::fclose(file);
    return false;
  }
  uint32_t record[4];
  while (std::fread(record, 4, 4, file) == 4) {
    uint32_t length = swapped ? swap32(record[2]) : record[2];
    Bytes    bytes(length);
    if (std::fread(bytes.data(), 1, length, file) != length) {
      error = path + ": truncated record";
      std::fclose(file);
      return false;
    }
    frames.push_back(std::move(bytes));
  }
  std::fclose(file);
  return true;
}

}  // namespace tb
