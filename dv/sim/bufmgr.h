// Buffer manager model: 4 KiB buffers by handle
#pragma once

#include <unordered_map>

#include "common.h"

namespace bft {

class BufferManager {
 public:
  void put(uint32_t handle, const Data& d) { buffers_[handle] = d; }
  Data get(uint32_t handle) const {
    auto it = buffers_.find(handle);
    return it == buffers_.end() ? Data::none() : it->second;
  }
  void drop(uint32_t handle) { buffers_.erase(handle); }
  void clear() {
    buffers_.clear();
    read_from.clear();
  }
  // Where the last NAND read into a handle came from, for messages
  std::unordered_map<uint32_t, uint32_t> read_from;
  size_t size() const { return buffers_.size(); }

 private:
  std::unordered_map<uint32_t, Data> buffers_;
};

}  // namespace bft
