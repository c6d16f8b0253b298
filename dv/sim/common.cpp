// Shared helpers of the testbench models
#include "common.h"

#include <cstdarg>
#include <cstring>

namespace bft {

Checker g_check;

std::string strf(const char* fmt, ...) {
  char buf[1024];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  return buf;
}

std::string Pua::str() const {
  return strf("d%u/p%u/b%u/pg%u/u%u", die, plane, block, page, unit);
}

BlobPtr Data::as_blob() const {
  if (kind == kBlob) return blob;
  auto b = std::make_shared<Blob>();
  if (kind == kErased) {
    b->fill(0xFF);
  } else {
    b->fill(0);
    if (kind == kToken) memcpy(b->data(), &token, 8);
  }
  return b;
}

bool Data::same(const Data& o) const {
  if (kind != o.kind) return false;
  if (kind == kToken) return token == o.token;
  if (kind == kBlob) return blob == o.blob || (blob && o.blob && *blob == *o.blob);
  return true;
}

std::string Data::str() const {
  switch (kind) {
    case kNone:
      return "empty";
    case kErased:
      return "erased";
    case kToken:
      return strf("token %016llx", (unsigned long long)token);
    case kBlob:
      return "4 KiB image";
    case kCorrupt:
      return "corrupt";
    case kMedia:
      return "media error";
  }
  return "?";
}

void Checker::fail(const std::string& where, const std::string& what) {
  std::string line = strf("[%llu] %s: %s", (unsigned long long)now(), where.c_str(), what.c_str());
  if (count_ == 0) first_ = line;
  count_++;
  if (!quiet_ && count_ <= 40) fprintf(stderr, "ERROR %s\n", line.c_str());
  if (!quiet_ && count_ == 41) fprintf(stderr, "ERROR (further errors not printed)\n");
}

void Checker::note(const std::string& what) {
  if (!quiet_) fprintf(stderr, "[%llu] %s\n", (unsigned long long)now(), what.c_str());
}

}  // namespace bft
